#!/usr/bin/env python3

import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import model as m  # noqa: E402

OP_STROBE, OP_WRITE, OP_COMMIT, OP_READ, OP_DP, OP_GUARD, OP_READY, OP_SEARCH, OP_END = range(1, 10)
TICK_MOD = m.TICK_MOD


class Scenario:
    def __init__(self, tick0=0, guard=64, slots=m.RECORD_SLOTS):
        self.tick0 = tick0
        self.guard = guard
        self.slots = slots
        self.events = defaultdict(list)
        self.stalls = []  # (from, to) cycles with the record sink not ready

    def at(self, cycle, *event):
        self.events[cycle].append(event)

    def write_plan(self, cycle, entries, first=0):
        """Three window writes per entry, one per cycle; returns the next free cycle."""
        for i, e in enumerate(entries):
            n = first + i
            self.at(cycle, 'W', n, 0, e.tick)
            self.at(cycle + 1, 'W', n, 1, e.offset & 0xFFFFFFFF)
            self.at(cycle + 2, 'W', n, 2, m.word2(e.length, e.rate, e.modulation, e.bin))
            cycle += 3
        return cycle


def entry(tick, length=256, rate=3, modulation=0, bin_=0, offset=0):
    return m.Entry(tick, offset, length, rate, modulation, bin_)


# SCENARIOS

def lockstep():
    """64 lockstep closes, rejects of every kind, reuse after release and record overflow."""
    s = Scenario()
    s.at(0, 'W', 5, 0, 0x12345678)
    s.at(1, 'R', 5, 0)
    s.at(2, 'R', 5, 3)
    plan = [entry(20000, bin_=i % 32, offset=i * 1000) for i in range(64)]
    plan += [entry(20000), entry(20000)]  # no free context
    plan += [entry(20000, modulation=3), entry(20000, length=100), entry(10)]  # invalid
    plan += [entry(19000)]  # out of order, late
    plan += [entry(21100)]  # no free context
    # QPSK, 8PSK and 16QAM
    plan += [entry(30000 + 4000 * k, rate=k % 4, length=128 + 64 * k, modulation=k)
             for k in range(3)]
    # examined one and two cycles after the first lockstep record departs
    plan += [entry(40014, bin_=1), entry(40014, bin_=2)]
    plan += [entry(30000 + 4000 * k, rate=k % 4, length=128 + 64 * k) for k in range(3, 8)]
    # behind the walk: exactly ARM_MIN_LEAD before its open, then two ticks short of it
    plan += [entry(100000), entry(100000 - 958), entry(100000 - 958)]
    plan += [entry(200000, rate=1, length=300)]  # long after the first releases
    c = s.write_plan(10, plan)
    s.at(c + 5, 'C', len(plan))
    s.at(c + 6, 'R', 3, 2)
    s.at(c + 7, 'W', 3, 0, 0)  # pending, refused
    s.at(c + 8, 'C', 3)  # pending, refused
    strobe1 = c + 100
    s.at(strobe1, 'S')
    s.at(strobe1 + 4000, 'S')  # early
    strobe2 = strobe1 + 110000
    s.at(strobe2, 'S')
    s.at(strobe2 + 8191, 'S')  # early by one cycle
    # frame 3: a bank of invalid entries whose rejects overflow a stalled sink
    bad = [entry(40000 + k, modulation=3) for k in range(700)]
    c = s.write_plan(strobe2 + 50, bad)
    s.at(c + 1, 'C', len(bad))
    strobe3 = strobe2 + 110000
    s.at(strobe3, 'S')
    s.stalls.append((strobe3 + 32100, strobe3 + 33300))
    return s, strobe3 + 40000


def drain():
    """Swap with draining, commits next to strobes, write protection and early strobes."""
    s = Scenario()
    frame_ticks = 2 * 8200
    plan_a = [entry(100), entry(frame_ticks + 64 - 2), entry(frame_ticks + 64),
              entry(frame_ticks + 500), entry(frame_ticks + 1000)]
    c = s.write_plan(0, plan_a)
    strobe1 = c + 200
    s.at(strobe1 - 1, 'C', len(plan_a))  # one cycle before the strobe
    s.at(strobe1, 'S')
    plan_b = [entry(200, bin_=3), entry(frame_ticks + 64 - 4, bin_=4), entry(5000, bin_=5),
              entry(frame_ticks + 2000, bin_=6)]
    c = s.write_plan(strobe1 + 10, plan_b)
    strobe2 = strobe1 + 8200
    s.at(strobe2, 'S')
    s.at(strobe2, 'C', len(plan_b))  # in the strobe cycle: swapped at the next strobe
    s.at(strobe2 + 3, 'W', 0, 0, 7)  # pending, refused
    s.at(strobe2 + 4, 'R', 1, 2)
    s.at(strobe2 + 40, 'S')  # early
    strobe3 = strobe2 + 8200
    s.at(strobe3, 'S')
    # the old bank drains after this strobe and stays protected
    s.at(strobe3 + 5, 'W', 0, 0, 9)
    s.at(strobe3 + 6, 'R', 2, 0)
    s.at(strobe3 + 7, 'C', 1)
    plan_c = [entry(300, bin_=9), entry(900, bin_=10)]
    c = s.write_plan(strobe3 + 8000, plan_c)
    strobe4 = strobe3 + 8200
    s.at(strobe4, 'S')
    s.at(strobe4 + 1, 'C', len(plan_c))  # one cycle after: swapped at the next strobe
    strobe5 = strobe4 + 8200
    s.at(strobe5, 'S')
    strobe6 = strobe5 + 9000
    s.at(strobe6, 'S')
    return s, strobe6 + 30000


def dp_reset():
    """Datapath reset in mid-traffic, across a strobe, and next to an arm."""
    s = Scenario()
    spacing = 20000
    plan = [entry(2000 * k + 100, rate=k % 4, length=128 + 32 * k, bin_=k) for k in range(12)]
    c = s.write_plan(0, plan)
    s.at(c + 2, 'C', len(plan))
    strobe1 = c + 50
    s.at(strobe1, 'S')
    # armed, active and not yet armed entries when the reset rises
    hit = strobe1 + 8192 + 5000
    s.at(hit, 'D', 1)
    s.at(hit + 1, 'W', 0, 0, 0xCAFE)
    s.at(hit + 2, 'R', 0, 0)
    s.at(hit + 400, 'D', 0)
    s.at(hit + 400, 'W', 0, 1, 0xBEEF)  # first cycle after the reset bit clears
    s.at(hit + 402, 'W', 0, 2, m.word2(200, 1, 0, 3))  # first cycle the datapath runs
    s.at(hit + 403, 'R', 0, 1)
    s.at(hit + 404, 'R', 0, 2)
    strobe2 = strobe1 + spacing
    s.at(strobe2, 'S')
    # held across a strobe: that frame is never walked
    strobe3 = strobe2 + spacing
    s.at(strobe3 - 20, 'D', 1)
    s.at(strobe3, 'S')
    s.at(strobe3 + 30, 'D', 0)
    strobe4 = strobe3 + spacing
    s.at(strobe4, 'S')
    # the first arm of a frame (rate 0, taken as soon as it joins its queue) is broadcast at
    # this many cycles after its strobe
    first_arm = (16384 + 100 - 64 - m.ARM_LEAD_MAX) // 2 + m.QUEUE_DELAY + m.ARM_DELAY
    strobe5 = strobe4 + spacing
    s.at(strobe5, 'S')
    s.at(strobe5 + first_arm + 1, 'D', 1)  # rises one cycle after the arm
    s.at(strobe5 + first_arm + 5, 'D', 0)
    strobe6 = strobe5 + spacing
    s.at(strobe6, 'S')
    s.at(strobe6 + first_arm, 'D', 1)  # rises in the arm cycle
    s.at(strobe6 + first_arm + 3, 'D', 0)
    strobe7 = strobe6 + spacing
    s.at(strobe7, 'S')
    return s, strobe7 + 120000


def wrap():
    """Timebase started just below its wrap, apertures spanning it, and a strobe before any commit."""
    start = TICK_MOD - 2 * 20000
    s = Scenario(tick0=start)
    s.at(2, 'S')  # nothing committed: arms nothing
    plan = [entry(1000 + 3000 * k, rate=k % 4, length=200 + 50 * k, bin_=k) for k in range(6)]
    c = s.write_plan(10, plan)
    s.at(c + 1, 'C', len(plan))
    strobe1 = 2 + 8192
    s.at(strobe1, 'S')
    strobe2 = strobe1 + 8192
    s.at(strobe2, 'S')
    strobe3 = strobe2 + 8192
    s.at(strobe3, 'S')
    return s, strobe3 + 100000


def random_mix(seed=1):
    """Random plans, strobe spacing, commits, guard, datapath resets and sink stalls."""
    import random
    rng = random.Random(seed)
    s = Scenario(guard=rng.choice([0, 64, 300]))
    strobes = []
    # fill both banks first, so every later commit covers written entries only
    for k in range(2):
        fill = [entry(rng.randint(0, 16000), rate=rng.randint(0, 3), length=rng.randint(128, 600),
                      bin_=rng.randint(0, 31)) for _ in range(40)]
        fill.sort(key=lambda e: e.tick)
        start = 5 if k == 0 else strobes[-1] + 8000
        c = s.write_plan(start, fill)
        s.at(c + 1, 'C', len(fill))
        strobes.append(max(c + 10, strobes[-1] + 8192) if strobes else c + 10)
        s.at(strobes[-1], 'S')
    cycle = strobes[-1] + 8000
    for frame in range(6):
        n = rng.randint(0, 40)
        spacing = rng.choice([8192, 8192 + rng.randint(1, 4000)])
        ticks = sorted(rng.randint(0, 2 * spacing) for _ in range(n))
        plan = []
        for t in ticks:
            if rng.random() < 0.1:
                t = max(0, t - rng.randint(0, 3000))  # out of order
            e = entry(t, rate=rng.randint(0, 3), length=rng.randint(128, 600),
                      bin_=rng.randint(0, 31), offset=rng.getrandbits(32),
                      modulation=len(plan) % 3)
            r = rng.random()
            if r < 0.03:
                e.modulation = 3
            elif r < 0.06:
                e.length = rng.choice([0, 127, 4097])
            plan.append(e)
        c = s.write_plan(cycle, plan)
        strobe = max(c + 10, (strobes[-1] + spacing) if strobes else c + 10)
        s.at(strobe + rng.choice([-50, -1, 0, 1]), 'C', len(plan))
        s.at(strobe, 'S')
        if rng.random() < 0.3:
            s.at(strobe + rng.randint(1, 8000), 'S')  # early
        strobes.append(strobe)
        cycle = strobe + rng.randint(20, 2000)
    for _ in range(2):
        a = rng.randint(strobes[2], strobes[-1])
        s.at(a, 'D', 1)
        s.at(a + rng.randint(10, 3000), 'D', 0)
    for _ in range(3):
        a = rng.randint(strobes[1], strobes[-1] + 20000)
        s.stalls.append((a, a + rng.randint(50, 400)))
    return s, strobes[-1] + 420000


def overload():
    """A full bank on one tick: a drain still running at the next strobe, and long record backlogs."""
    s = Scenario()
    plan = [entry(16000, bin_=i % 32) for i in range(4096)]
    c = s.write_plan(0, plan)
    s.at(c + 1, 'C', len(plan))
    strobe1 = c + 10
    s.at(strobe1, 'S')
    strobe2 = strobe1 + 8192
    s.at(strobe2, 'S')
    strobe3 = strobe2 + 8192
    s.at(strobe3, 'S')
    strobe4 = strobe3 + 30000
    s.at(strobe4, 'S')
    return s, strobe4 + 40000


def first_entry():
    """Entries due in the first cycle of a walk, with the commit one cycle before the strobe."""
    s = Scenario(guard=16000)
    plan = [entry(10), entry(20), entry(16000 + 100, rate=2), entry(16000 + 200, rate=3)]
    c = s.write_plan(0, plan)
    strobe1 = c + 20
    s.at(strobe1 - 1, 'C', len(plan))
    s.at(strobe1, 'S')
    plan_b = [entry(30), entry(16000 + 300, rate=1)]
    c = s.write_plan(strobe1 + 8000, plan_b)
    strobe2 = strobe1 + 8192
    s.at(strobe2 - 1, 'C', len(plan_b))
    s.at(strobe2, 'S')
    strobe3 = strobe2 + 8192
    s.at(strobe3, 'S')
    return s, strobe3 + 60000


def release():
    """Drain-time release at every rate and search length, lockstep drains and reuse at release."""
    s = Scenario()
    spacing = 40000
    # one burst per rate, at the default search and at the longest
    plan = [entry(1000 + 6000 * r, rate=r, length=128 + 100 * r, bin_=r) for r in range(4)]
    c = s.write_plan(0, plan)
    s.at(c + 1, 'C', len(plan))
    strobe1 = c + 10
    s.at(strobe1, 'S')
    strobe2 = strobe1 + spacing
    s.at(strobe2 - 100, 'P', 255)
    s.at(strobe2, 'S')
    strobe3 = strobe2 + spacing
    s.at(strobe3 - 100, 'P', 0)
    s.at(strobe3, 'S')
    # 64 contexts draining together are released one per cycle, lowest first; the entry
    # examined in the first release cycle takes that context, the one just before finds none
    strobe4 = strobe3 + spacing
    s.at(strobe4 - 100, 'P', 8)
    t0 = 2000
    dur = m.duration_ticks(128, 3)
    drain = t0 + s.guard + dur + m.drain_ticks(3, 8)
    # open - A on the first tick at or after the drain tick, and one cycle earlier
    reuse = drain + (drain % 2) + m.ARM_LEAD[3] + s.guard
    lockstep = [entry(t0, length=128, bin_=k % 32) for k in range(64)]
    lockstep += [entry(reuse - 2, bin_=7), entry(reuse, bin_=8), entry(reuse, bin_=9)]
    c = s.write_plan(strobe3 + 10, lockstep)
    s.at(c + 1, 'C', len(lockstep))
    s.at(strobe4, 'S')
    strobe5 = strobe4 + spacing
    s.at(strobe5, 'S')
    return s, strobe5 + 30000


def lockstep_lone():
    """32 lockstep closes followed a few cycles later by a lone close."""
    s = Scenario()
    plan = [entry(3000, length=128, bin_=k) for k in range(32)]
    plan += [entry(3000 + 6, length=128, bin_=5), entry(3000 + 40, length=128, bin_=6),
             entry(3000 + 70, length=128, bin_=7)]
    c = s.write_plan(0, plan)
    s.at(c + 1, 'C', len(plan))
    strobe1 = c + 10
    s.at(strobe1, 'S')
    strobe2 = strobe1 + 20000
    s.at(strobe2, 'S')
    return s, strobe2 + 20000


def store_full():
    """A record store of 16 slots: entries beyond it are refused while contexts are free."""
    s = Scenario(slots=16)
    plan = [entry(3000 + 200 * k, length=128, bin_=k % 32) for k in range(24)]
    # long after the first records have left, their slots serve again
    plan += [entry(30000 + 300 * k, length=128, rate=k % 4, bin_=k) for k in range(20)]
    c = s.write_plan(0, plan)
    s.at(c + 1, 'C', len(plan))
    strobe1 = c + 10
    s.at(strobe1, 'S')
    strobe2 = strobe1 + 60000
    s.at(strobe2, 'S')
    return s, strobe2 + 70000


def ranges():
    """Frame-ended ranges of two frames pending at once, each pair starting at different plan indices."""
    # A sweep of frames whose range leaves behind armed records due just before it, with the next
    # range announced at set offsets from its first and last departure. Then a bank still draining
    # at the second strobe after its own, which is walked to its end before the next frame.
    s = Scenario()
    frame_cycles = m.FRAME_LEAD // 2
    due_after_strobe = frame_cycles + m.REPORT_LATENCY
    push_length = 350
    # (armed records due one cycle before the range, range size, offset of its announcement
    # from the first departure of the range before)
    sweep = [(30, 100, None), (29, 1500, -4126), (28, 40, 750)]
    sweep += [(30 - k % 7, 40, offset) for k, offset in enumerate(range(40 - 8, 40 + 2))]
    sweep += [(30 - k % 5, 40, offset) for k, offset in enumerate(range(-3, 2))]
    lump = 3000  # entries opening together 100 ticks before the next frame start

    # a range leaves behind its pushers and the two records due with it
    ahead = [pushers + 3 for pushers, _, _ in sweep]
    spacing = [frame_cycles]
    for k in range(1, len(sweep)):
        spacing.append(sweep[k][2] + due_after_strobe + ahead[k - 1] - 3)
    # the frame walked again is 4,960 ticks longer, so its range starts at another index
    spacing += [frame_cycles] * 2 + [frame_cycles + 2480]
    assert min(spacing) >= frame_cycles

    plans = []
    for k, (pushers, size, _) in enumerate(sweep):
        ticks = 2 * spacing[k]
        close_tick = ticks - 2 - s.guard - m.duration_ticks(push_length, 3)
        plan = [entry(s.guard, modulation=3, bin_=31)]  # due with the previous frame's range
        plan += [entry(close_tick, length=push_length, bin_=i, offset=i * 77777) for i in range(pushers)]
        plan += [entry(close_tick + 2, length=push_length, bin_=30 + i) for i in range(2)]
        plan += [entry(ticks + 5000 + i, bin_=i % 32) for i in range(size)]
        plans.append(plan)
    # still draining at the next strobe but one, and walked to its last entry
    plans.append([entry(s.guard, modulation=3, bin_=31)] +
                 [entry(2 * frame_cycles - 100 + s.guard, modulation=3, bin_=i % 32) for i in range(lump)])
    # walked again in the frame after, where its own range ends
    rewalked = [entry(s.guard, modulation=3, bin_=31)] + \
        [entry(3000 + 40 * i, rate=i % 4, length=200, bin_=i) for i in range(5)] + \
        [entry(2 * frame_cycles + 5000 + i, bin_=i % 32) for i in range(60)]
    plans.append(rewalked)
    plans.append(None)  # no commit: the active bank is walked again
    plans.append([entry(s.guard, modulation=3, bin_=31), entry(3000, rate=2, length=200, bin_=3),
                  entry(9000, rate=1, length=150, bin_=4)])

    strobes = []
    cycle = 10
    for k, plan in enumerate(plans):
        if plan is not None:
            c = s.write_plan(cycle, plan)
            s.at(c + 1, 'C', len(plan))
        else:
            c = cycle
        strobe = c + 10 if k == 0 else strobes[-1] + spacing[k - 1]
        assert strobe >= c + 10, 'plan %d written too late' % k
        s.at(strobe, 'S')
        strobes.append(strobe)
        # the next bank is free once this walk's bank has stopped draining
        cycle = strobe + 20
        if k == len(sweep) + 2:
            cycle = strobe + lump // 2 + 200
    draining = len(sweep)

    def check(mdl):
        """Departures of the sweep's ranges worked out from the record rules, and the overlap each sets up."""
        by_key = {((w >> 111) & 0xFFFF, (w >> 99) & 0xFFF): d for d, w, _ in mdl.departures}
        for k, (pushers, size, _) in enumerate(sweep):
            frame = k + 1
            due = strobes[k + 1] + due_after_strobe
            first = due + ahead[k] - 2
            for i in range(size):
                got = by_key[(frame, ahead[k] + i)]
                if got != first + i:
                    raise SystemExit('frame %d range record %d departs in cycle %d, worked out %d'
                                     % (frame, i, got, first + i))
            marker = by_key[(frame + 1, 0)]
            if marker != first + size:
                raise SystemExit('frame %d marker departs in cycle %d, worked out %d'
                                 % (frame + 1, marker, first + size))
            announced = [(c, index) for c, f, index in mdl.ranges if f == frame]
            if announced != [(strobes[k + 1] + 1, ahead[k])]:
                raise SystemExit('frame %d range announced as %s' % (frame, announced))
            if k + 1 < len(sweep):
                offset = strobes[k + 2] + 1 - first
                if offset != sweep[k + 1][2]:
                    raise SystemExit('frame %d range announced %d cycles from the first departure of frame %d, '
                                     'expected %d' % (frame + 1, offset, frame, sweep[k + 1][2]))
                print('frame %d range of %d from index %d leaves in cycles %d to %d; frame %d range announced '
                      'in cycle %d' % (frame, size, ahead[k], first, first + size - 1, frame + 1, strobes[k + 2] + 1))
        lump_frame = draining + 1
        lump_last = max(c for c, f, _ in mdl.examined if f == lump_frame)
        after_first = min(c for c, f, _ in mdl.examined if f == lump_frame + 1)
        if lump_last <= strobes[draining + 2]:
            raise SystemExit('frame %d is walked to its end before the second strobe after its own'
                             % lump_frame)
        if any(f == lump_frame for _, f, _ in mdl.ranges) or after_first <= lump_last:
            raise SystemExit('frame %d is not walked to its last entry before frame %d'
                             % (lump_frame, lump_frame + 1))
        rewalked_range = [(c, index) for c, f, index in mdl.ranges if f == lump_frame + 1]
        if len(rewalked_range) != 1 or rewalked_range[0][1] != 6:
            raise SystemExit('frame %d range announced as %s' % (lump_frame + 1, rewalked_range))
        print('frame %d walked to its last entry in cycle %d, %d cycles after the second strobe '
              'after its own' % (lump_frame, lump_last, lump_last - strobes[draining + 2]))
        for (_, _, before), (_, _, after) in zip(mdl.ranges, mdl.ranges[1:]):
            if before == after:
                raise SystemExit('two ranges in a row start at index %d' % before)
        print('ranges announced (cycle, frame, first index):', mdl.ranges)

    s.check = check
    return s, strobes[-1] + 40000

def walk_behind():
    """A cluster that keeps the walk of a frame going past the next frame's strobe and the one
    after it, with strobes exactly FRAME_LEAD apart."""
    s = Scenario()
    frame_cycles = m.FRAME_LEAD // 2
    cluster_tick = m.FRAME_LEAD - 100 + s.guard  # opens 100 ticks before the next frame start
    first_late = 1398
    plan = [entry(s.guard, modulation=3), entry(s.guard, modulation=3)]
    plan += [entry(2000, rate=2, length=200, bin_=5)]
    plan += [entry(cluster_tick, modulation=3 if i < first_late else 0, bin_=i % 32)
             for i in range(3, 1503)]
    c = s.write_plan(0, plan)
    s.at(c + 1, 'C', len(plan))
    strobes = [c + 10 + frame_cycles * k for k in range(4)]
    for strobe in strobes:
        s.at(strobe, 'S')

    def check(mdl):
        status = {}
        armed = set()
        for _, w, ctx in mdl.departures:
            key = ((w >> 111) & 0xFFFF, (w >> 99) & 0xFFF)
            status[key] = (w >> 89) & 0xF
            if ctx is not None:
                armed.add(key)
        frames = range(1, len(strobes) + 1)
        if len(status) != len(strobes) * len(plan):
            raise SystemExit('%d records for %d entries' % (len(status), len(strobes) * len(plan)))
        ended = sorted(key for key, st in status.items() if st == m.FRAME_ENDED)
        if ended:
            raise SystemExit('%d entries frame ended, the first %s' % (len(ended), ended[0]))
        for frame in frames:
            if (frame, 2) not in armed:
                raise SystemExit('entry 2 of frame %d is not armed' % frame)
            late = [i for i in range(3, len(plan)) if status[(frame, i)] == m.LATE]
            if late != list(range(first_late, len(plan))):
                raise SystemExit('frame %d: entries %s rejected as late' % (frame, late[:5]))
        last = {f: max(c for c, g, _ in mdl.examined if g == f) for f in frames}
        first = {f: min(c for c, g, _ in mdl.examined if g == f) for f in frames}
        if last[1] <= strobes[2]:
            raise SystemExit('frame 1 is walked to its end before the third strobe')
        for f in frames[1:]:
            if first[f] <= last[f - 1]:
                raise SystemExit('frame %d examined before frame %d ends' % (f, f - 1))
        print('frame 1 walked to its last entry %d cycles after the third strobe'
              % (last[1] - strobes[2]))

    s.check = check
    return s, strobes[-1] + 40000


def arm_order():
    """Mixed rates in tick order whose arm order differs from plan order, across a plan swap
    with a 16 Msym/s burst spanning the frame boundary, and equal arm ticks of two rates."""
    s = Scenario()
    spacing = 20000  # frames of 40,000 ticks
    a_plan = [entry(39000, rate=3, length=256, bin_=1),  # spans the boundary
              entry(39700, rate=3, length=128, bin_=2),  # opens in the last FRAME_LEAD - A(3) ticks
              entry(39950, rate=1, length=128, bin_=3),
              entry(41000, rate=0, length=128, bin_=4)]  # past the new frame start: frame ended
    c = s.write_plan(0, a_plan)
    s.at(c + 1, 'C', len(a_plan))
    strobe1 = c + 10
    s.at(strobe1, 'S')
    # equal arm ticks at 16 and 8 Msym/s in tick order and out of it, and a 2 Msym/s entry one
    # tick ahead of them, which still waits the two cycles from its examination
    tie = 9000
    tie2 = 14000
    b_plan = [entry(100, rate=0, length=128, bin_=5),
              entry(2000, rate=2, length=128, bin_=6),
              entry(2100, rate=3, length=128, bin_=7),
              entry(tie, rate=3, length=128, bin_=8),
              entry(tie + m.ARM_LEAD[2] - m.ARM_LEAD[3], rate=2, length=128, bin_=9),
              entry(tie + m.ARM_LEAD[0] - m.ARM_LEAD[3] - 1, rate=0, length=128, bin_=10),
              entry(tie2, rate=2, length=128, bin_=11),
              entry(tie2 - m.ARM_LEAD[2] + m.ARM_LEAD[3], rate=3, length=128, bin_=12)]
    c = s.write_plan(strobe1 + 20, b_plan)
    s.at(c + 1, 'C', len(b_plan))
    strobe2 = strobe1 + spacing
    s.at(strobe2, 'S')
    strobe3 = strobe2 + spacing
    s.at(strobe3, 'S')

    def check(mdl):
        order = [(frame, index) for _, _, frame, index, _, _, _ in sorted(mdl.arms)]
        print('arm order (frame, index):', order)
        first = order[:8]
        if first[:4] != [(2, 0), (1, 2), (1, 0), (1, 1)]:
            raise SystemExit('arms around the swap in order %s' % first[:4])
        ties = [key for key in order if key[0] == 2 and key[1] in (3, 4, 5, 6, 7)]
        if ties != [(2, 3), (2, 4), (2, 5), (2, 6), (2, 7)]:
            raise SystemExit('equal arm ticks taken in order %s' % ties)
        ended = [(d, w) for d, w, _ in mdl.departures
                 if ((w >> 111) & 0xFFFF, (w >> 99) & 0xFFF) == (1, 3)]
        if not ended or ((ended[0][1] >> 89) & 0xF) != m.FRAME_ENDED:
            raise SystemExit('the entry opening past the new frame start is not frame ended')
        spanning = [a for a in mdl.arms if (a[2], a[3]) == (1, 0)]
        if not spanning or spanning[0][0] <= strobe2:
            raise SystemExit('the spanning burst was not armed after the swap')

    s.check = check
    return s, strobe3 + 40000


def queue_full():
    """65 entries of one rate in one queue window, 64 of them on one arm tick, and 64 entries
    of 2 Msym/s on one open tick."""
    s = Scenario()
    plan = [entry(20000, rate=3, length=128, bin_=k % 32) for k in range(65)]
    plan += [entry(34000, rate=0, length=128, bin_=k % 32) for k in range(64)]
    c = s.write_plan(0, plan)
    s.at(c + 1, 'C', len(plan))
    strobe1 = c + 10
    s.at(strobe1, 'S')

    def check(mdl):
        status = {((w >> 99) & 0xFFF): (w >> 89) & 0xF for _, w, _ in mdl.departures}
        if status[64] != m.NO_CONTEXT or any(status[i] == m.NO_CONTEXT for i in range(64)):
            raise SystemExit('the 65th entry of a full queue is not the one rejected')
        for rate in (3, 0):
            waits = [cyc - ready for cyc, r, _, _, ready in mdl.takes if r == rate]
            if len(waits) != 64 or max(waits) > 63:
                raise SystemExit('rate %d: %d entries taken, longest wait %d cycles'
                                 % (rate, len(waits), max(waits)))
            print('rate %d: 64 entries taken, longest wait past the arm cycle %d cycles'
                  % (rate, max(waits)))

    s.check = check
    return s, strobe1 + 60000

def restart():
    """Entries waiting in their arm queues across a datapath reset, taken before, at and after the
    end of the restart, at 16, 8 and 4 Msym/s."""
    s = Scenario()
    spacing = 12000
    hold = 100  # cycles the reset bit is set
    strobe = 60
    takes = []  # (frame, index, take cycle, aborted)
    plans = []
    strobes = []
    for k, rate in enumerate((3, 2, 1)):
        strobes.append(strobe)
        frame_start = 2 * strobe + m.FRAME_LEAD
        clear = strobe + m.FRAME_LEAD // 2 + 3000
        limit = clear + 2 + m.RESTART_CYCLES  # first cycle an entry is armed again
        cycles = [clear + 20, clear + 120, clear + 220, limit - 8, limit - 1, limit, limit + 8]
        if rate == 3:
            cycles.append(limit + 1300)  # examined after the clear: frame ended
        plan = []
        for i, cyc in enumerate(cycles):
            tick = 2 * cyc + m.ARM_LEAD[rate] + s.guard - frame_start
            plan.append(entry(tick, rate=rate, length=128, bin_=(5 * i + k) % 32))
            takes.append((k + 1, i, cyc, cyc < limit))
        plans.append(plan)
        s.at(clear - hold, 'D', 1)
        s.at(clear, 'D', 0)
        strobe += spacing
    cycle = 0
    for k, plan in enumerate(plans):
        c = s.write_plan(cycle, plan)
        assert c + 1 < strobes[k]
        s.at(c + 1, 'C', len(plan))
        s.at(strobes[k], 'S')
        cycle = strobes[k] + 20

    def check(mdl):
        status = {((w >> 111) & 0xFFFF, (w >> 99) & 0xFFF): (w >> 89) & 0xF
                  for _, w, _ in mdl.departures}
        taken = {(frame, index): cyc for cyc, _, frame, index, _ in mdl.takes}
        for frame, index, cyc, aborted in takes:
            if (frame, index) not in taken:
                if status[(frame, index)] != m.FRAME_ENDED:
                    raise SystemExit('frame %d entry %d never taken' % (frame, index))
                continue
            if taken[(frame, index)] != cyc:
                raise SystemExit('frame %d entry %d taken in cycle %d, meant for %d'
                                 % (frame, index, taken[(frame, index)], cyc))
            armed = status[(frame, index)] in (m.DETECTED, m.MISSED)
            if armed == aborted or (aborted and status[(frame, index)] != m.ABORTED):
                raise SystemExit('frame %d entry %d taken in cycle %d has status %d'
                                 % (frame, index, cyc, status[(frame, index)]))
        print('restart: %d entries taken across the limit' % len(takes))

    s.check = check
    return s, strobes[-1] + spacing + 20000


def busy_reuse():
    """Six entries on one bin, each taken in the release cycle of the one before."""
    s = Scenario()
    spacing = m.ARM_LEAD[3] + 2 * s.guard + m.drain_ticks(3, m.SEARCH_DEFAULT) + \
        m.duration_ticks(128, 3)
    plan = [entry(2000 + k * spacing, rate=3, length=128, bin_=4) for k in range(6)]
    c = s.write_plan(0, plan)
    s.at(c + 1, 'C', len(plan))
    strobe1 = c + 10
    s.at(strobe1, 'S')

    def check(mdl):
        released = [cyc for cyc, ctx in mdl.releases if ctx == 0]
        taken = [cyc for cyc, _, _, _, _ in mdl.takes]
        if [a[1] for a in mdl.arms] != [0] * 6 or taken[1:] != released[:5]:
            raise SystemExit('entries taken in cycles %s, context 0 released in %s'
                             % (taken, released))
        print('busy_reuse: context 0 taken again in its release cycles', released[:5])

    s.check = check
    return s, strobe1 + 8192 + 6 * spacing // 2 + 20000


SCENARIOS = {'lockstep': lockstep, 'drain': drain, 'reset': dp_reset, 'wrap': wrap,
             'random1': lambda: random_mix(1), 'random2': lambda: random_mix(2),
             'overload': overload, 'first': first_entry, 'release': release,
             'lockstep_lone': lockstep_lone, 'store_full': store_full, 'ranges': ranges,
             'arm_order': arm_order, 'queue_full': queue_full, 'walk_behind': walk_behind,
             'restart': restart, 'busy_reuse': busy_reuse}


def run(name, outdir):
    s, end = SCENARIOS[name]()
    mdl = m.Model(tick0=s.tick0, guard=s.guard, slots=s.slots)
    # cycle, frame and first index of every frame-ended range the model announces
    mdl.ranges = []
    model_end_range = mdl.end_range

    def end_range(walk, first, due_tick):
        if first < len(walk.entries):
            mdl.ranges.append((mdl.cycle, walk.frame, first))
        model_end_range(walk, first, due_tick)

    mdl.end_range = end_range
    # cycle, frame and plan index of every examination
    mdl.examined = []
    model_examine = mdl.examine

    def examine(walk, e):
        mdl.examined.append((mdl.cycle, walk.frame, walk.idx))
        model_examine(walk, e)

    mdl.examine = examine
    check = getattr(s, 'check', None)
    stim = []
    win_expect = []
    stim.append((0, OP_GUARD, s.guard, 0, 0, 0))
    stim.append((0, OP_READY, 1, 0, 0, 0))
    for a, b in s.stalls:
        stim.append((a, OP_READY, 0, 0, 0, 0))
        stim.append((b, OP_READY, 1, 0, 0, 0))
    stall_windows = list(s.stalls)
    reads = []
    draining = []  # (cycle, STATUS bit 4) at every change, seen a cycle after the model's step
    was_draining = False
    for cyc in range(end):
        mdl.cycle = cyc
        strobe = False
        for ev in s.events.get(cyc, []):
            kind = ev[0]
            if kind == 'S':
                strobe = True
                stim.append((cyc, OP_STROBE, 0, 0, 0, 0))
            elif kind == 'W':
                err = mdl.write(ev[1], ev[2], ev[3])
                if err and check is not None:
                    raise SystemExit('window write refused in cycle %d' % cyc)
                stim.append((cyc, OP_WRITE, ev[1], ev[2], ev[3], 0))
                win_expect.append((cyc + 2, int(err), 0))
            elif kind == 'C':
                err = mdl.commit(ev[1])
                stim.append((cyc, OP_COMMIT, ev[1], 0, 0, 0))
                win_expect.append((cyc + 2, int(err), 0))
            elif kind == 'R':
                stim.append((cyc, OP_READ, ev[1], ev[2], 0, 0))
                reads.append((cyc, ev[1], ev[2]))
            elif kind == 'D':
                mdl.set_dp(bool(ev[1]))
                stim.append((cyc, OP_DP, ev[1], 0, 0, 0))
            elif kind == 'G':
                mdl.guard_next = ev[1]
                stim.append((cyc, OP_GUARD, ev[1], 0, 0, 0))
            elif kind == 'P':
                mdl.search = ev[1]
                stim.append((cyc, OP_SEARCH, ev[1], 0, 0, 0))
        mdl.step(strobe)
        if bool(mdl.waiting) != was_draining:
            was_draining = bool(mdl.waiting)
            draining.append((cyc + 1, int(was_draining)))
        # a read reaches the bank one cycle after the request
        for r in [r for r in reads if r[0] == cyc]:
            win_expect.append((cyc + 2, 0, mdl.read(r[1], r[2])))
    if mdl.pending_records or mdl.range_queue or any(mdl.queues):
        raise SystemExit('scenario ends before every record has departed')
    if check is not None:
        check(mdl)
    stim.append((end, OP_END, 0, 0, 0, 0))
    stim.sort(key=lambda x: (x[0], x[1]))

    with open(os.path.join(outdir, 'stim.txt'), 'w') as f:
        for row in stim:
            f.write('%d %d %x %x %x %x\n' % row)
    with open(os.path.join(outdir, 'window.txt'), 'w') as f:
        for row in sorted(win_expect):
            f.write('%d %d %x\n' % row)
    with open(os.path.join(outdir, 'arms.txt'), 'w') as f:
        for cyc, ctx, frame, index, sched, open_, close in mdl.arms:
            f.write('%d %d %d %d %x %x %x\n' % (cyc, ctx, frame & 0xFFFF, index,
                                                 sched % TICK_MOD, open_ % TICK_MOD,
                                                 close % TICK_MOD))
    with open(os.path.join(outdir, 'draining.txt'), 'w') as f:
        for row in draining:
            f.write('%d %d\n' % row)
    with open(os.path.join(outdir, 'releases.txt'), 'w') as f:
        for cyc, ctx in mdl.releases:
            f.write('%d %d\n' % (cyc, ctx))
    with open(os.path.join(outdir, 'busy.txt'), 'w') as f:
        for cyc, mask in mdl.busy:
            f.write('%d %016x\n' % (cyc, mask))
    kept, lost = fifo_outcome(mdl.departures, stall_windows)
    with open(os.path.join(outdir, 'records.txt'), 'w') as f:
        for cyc, word, ctx, check in kept:
            f.write('%d %032x %d %d\n' % (cyc, word, -1 if ctx is None else ctx, check))
    with open(os.path.join(outdir, 'summary.txt'), 'w') as f:
        f.write('%d %d %d\n' % (len(kept), lost, int(mdl.strobe_early)))
    statuses = defaultdict(int)
    for _, word, _ in mdl.departures:
        statuses[(word >> 89) & 0xF] += 1
    for cyc, word, _ in mdl.departures:
        print('%8d frame %5d index %4d ctx %2d status %d' % (
            cyc, (word >> 111) & 0xFFFF, (word >> 99) & 0xFFF, (word >> 93) & 0x3F,
            (word >> 89) & 0xF))
    print(name, 'records', len(mdl.departures), 'lost', lost, 'arms', len(mdl.arms),
          'releases', len(mdl.releases),
          'status counts', dict(statuses))


def fifo_outcome(departures, stalls):
    """The record FIFO holds RECORD_FIFO_DEPTH records while the sink is stalled."""
    kept = []
    lost = 0
    for cyc, word, ctx in departures:
        stalled = [w for w in stalls if w[0] <= cyc < w[1]]
        after = [w for w in stalls if w[1] <= cyc < w[1] + 2 * m.RECORD_FIFO_DEPTH + 8]
        if stalled:
            a = stalled[0][0]
            held = sum(1 for k in kept if k[0] >= a)
            if held >= m.RECORD_FIFO_DEPTH:
                lost += 1
                continue
            kept.append((cyc, word, ctx, 0))
        elif after:
            kept.append((cyc, word, ctx, 0))
        else:
            kept.append((cyc, word, ctx, 1))
    return kept, lost


if __name__ == '__main__':
    run(sys.argv[1], sys.argv[2])
