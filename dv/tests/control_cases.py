import sys

# Loaded by generate.py after corner_cases, whose case class it uses.
generate = sys.modules.get("generate") or sys.modules["__main__"]
corner_cases = sys.modules["corner_cases"]
control = generate.control
waveform = generate.waveform
entry = generate.entry
AXI_SPACING = generate.AXI_SPACING
COMMIT_MARGIN = generate.COMMIT_MARGIN

REG_CTRL = generate.REG_CTRL
REG_STATUS = generate.REG_STATUS
REG_GUARD = generate.REG_GUARD
REG_CTX_BUSY_LO = generate.REG_CTX_BUSY_LO
REG_CTX_BUSY_HI = generate.REG_CTX_BUSY_HI
REG_TBG_PATTERN = 0x015C
STATUS_DRAINING = 1 << 4
# Which bank takes the first commit is not specified, so the bank bits 0 to 2 are not checked.
STATUS_UNBANKED = 0xFFFFFFF8
READ_SAMPLE_DELAY = 1  # a read returns the register as it stands in the cycle after its address


class ControlCase(corner_cases.CornerCase):
    """Host actions tied to exact cycles: writes and reads taken in their own cycle, and meets."""

    def write_at(self, addr, data, cycle):
        assert cycle >= self.cursor, "exact write at %d behind the host queue at %d" % (cycle, self.cursor)
        self.actions.append((cycle, "write_at", addr, data & 0xFFFFFFFF))
        self.cursor = cycle + AXI_SPACING
        return cycle

    def read_at(self, addr, data, cycle, mask=0xFFFFFFFF):
        assert cycle >= self.cursor, "exact read at %d behind the host queue at %d" % (cycle, self.cursor)
        text = "%d read_at %x %x" % (cycle, addr, data & mask)
        if mask != 0xFFFFFFFF:
            text += " %x" % mask
        self.extra_actions.append((cycle, text))
        self.cursor = cycle + AXI_SPACING
        return cycle

    def meet(self, addr, old, new, hold, cycle=None):
        """A read and a write of new to addr presented together, behind a read whose rready is held
        low for hold cycles when hold is not zero; the testbench expects old unless the write was
        taken before the read's address."""
        cycle = max(self.cursor, cycle or 0)
        self.extra_actions.append((cycle, "%d meet %x %x %x %d" % (cycle, addr, old, new, hold)))
        self.cursor = cycle + hold + 4 * AXI_SPACING
        return cycle

    def model(self):
        return control.run(self.actions, self.detector)


def status_word(model):
    return STATUS_DRAINING if model.draining() else 0


# DATAPATH RESTART
RESTART_STEPS = (-16, -8, -1, 0, 1, 8, 16, 200)  # take cycles around the first cycle that arms again
RESTART_LATE_TICKS = 1200  # burst arrival after F + T


def case_dp_restart():
    """Entries waiting in their arm queues across a DATAPATH_RESET, taken on both sides of the
    restart limit."""
    case = ControlCase("dp_restart", seed=5100, guard=1500)
    case.write(REG_GUARD, case.guard)
    rate = 3
    restart = control.WRITE_IN_FORCE + control.DP_HOLD_TAIL + control.RESTART_CYCLES
    takes = [-100, 1, 20] + [restart + step for step in RESTART_STEPS]
    bins = [2 * k + 1 for k in range(len(takes))]
    assert bins[-1] < 32

    strobe = case.cursor + (4 * (len(takes) + 1) + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD
    clear = strobe + control.FRAME_LEAD // 2 + 4000
    queue_wait = (control.A_MAX - control.arm_lead(rate)) // 2
    last_examined = clear + takes[-1] - queue_wait
    set_cycle = max(clear - 400, last_examined + 40)
    assert clear - set_cycle >= 40, "restart limit too long for the arm queue wait at 16 Msym/s"

    to_tick = lambda take: 2 * take + control.arm_lead(rate) + case.guard - frame_start
    entries = [entry(to_tick(clear + take), rate, 128, b) for take, b in zip(takes, bins)]
    entries.sort(key=lambda e: e.tick)
    case.load_plan(entries)
    case.strobe(strobe)
    case.write_at(REG_CTRL, 1, set_cycle)
    case.write_at(REG_CTRL, 0, clear)
    for index, plan_entry in enumerate(entries):
        period = waveform.symbol_ticks(plan_entry.rate)
        case.burst(1, index, plan_entry, esn0=15.0, timing=RESTART_LATE_TICKS / period, freq=0.0)

    records = {r.index: r for r in case.model().records}
    for index, plan_entry in enumerate(entries):
        record = records[index]
        assert record.walk_cycle < set_cycle, "entry %d examined after the reset" % index
        offset = record.take_cycle - clear
        expected = control.ABORTED if record.take_cycle < clear + restart else control.DETECTED
        assert record.status == expected, "entry %d taken %+d: %s" % (
            index, offset, control.STATUS_NAMES[record.status])
    offsets = sorted(r.take_cycle - clear for r in records.values() if r.entry.rate == rate)
    assert offsets == sorted(takes), offsets
    return case


def case_dp_restart_2m():
    """2 Msym/s entries held in their queue behind 64 16 Msym/s entries across a short
    DATAPATH_RESET, so that the arm stage takes them after the clear."""
    case = ControlCase("dp_restart_2m", seed=5150, guard=512)
    case.write(REG_GUARD, case.guard)
    backlog, waiting = control.ARM_QUEUE, 4
    strobe = case.cursor + (4 * (backlog + waiting) + 1) * AXI_SPACING + COMMIT_MARGIN
    frame_start = 2 * strobe + control.FRAME_LEAD
    take_first = strobe + control.FRAME_LEAD // 2 + 3000  # arm cycle of the backlog
    backlog_tick = 2 * take_first + control.arm_lead(3) + case.guard - frame_start
    # The 2 Msym/s lead is the walk's own, so these are examined in their arm cycle, 8 cycles
    # after the backlog's, and wait behind it.
    waiting_tick = 2 * (take_first + 8) + control.arm_lead(0) + case.guard - frame_start
    entries = [entry(backlog_tick, 3, 128, k % 32) for k in range(backlog)]
    entries += [entry(waiting_tick, 0, 128, 4 + 8 * k) for k in range(waiting)]
    case.load_plan(entries)
    case.strobe(strobe)
    set_cycle = case.write_at(REG_CTRL, 1, take_first + 16)
    clear = case.write_at(REG_CTRL, 0, set_cycle + 16)
    for index in range(backlog, backlog + waiting):
        case.burst(1, index, entries[index], esn0=20.0, timing=0.1, freq=0.01)

    model = case.model()
    records = {r.index: r for r in model.records}
    restart = clear + control.WRITE_IN_FORCE + control.DP_HOLD_TAIL + control.RESTART_CYCLES
    for index in range(backlog, backlog + waiting):
        record = records[index]
        assert record.walk_cycle < set_cycle and clear < record.take_cycle < restart, (
            index, record.walk_cycle, record.take_cycle)
        assert record.status == control.ABORTED and record.ctx == 0
    return case


# HOST READ AND WRITE IN ONE CYCLE
def case_host_meet():
    """A register and a plan-window word read and written in one cycle, with and without a read
    response waiting."""
    case = ControlCase("host_meet", seed=5200, guard=64)
    case.write(REG_GUARD, case.guard)
    case.write(REG_TBG_PATTERN, 190)
    case.read(REG_TBG_PATTERN, 190)
    case.meet(REG_TBG_PATTERN, 190, 191, hold=15)
    case.read(REG_TBG_PATTERN, 191)
    case.meet(REG_TBG_PATTERN, 191, 192, hold=0)
    case.read(REG_TBG_PATTERN, 192)

    # the plan-window word is in the shadow bank after the swap, with no commit pending
    case.load_plan([entry(2000, 3, 128, 7)])
    strobe = case.strobe()
    word = control.PLAN_WINDOW + 16 * 5
    case.write(word, 240, cycle=strobe + 16)
    case.read(word, 240)
    case.meet(word, 240, 241, hold=0)
    case.read(word, 241)
    case.meet(word, 241, 242, hold=15)
    case.read(word, 242)
    case.model_results = False
    return case


# CTX_BUSY AT THE RELEASE SEAM
def case_ctx_busy_seam():
    """Six entries on one carrier, each taken in the release cycle of the one before, so context 0
    is held throughout; CTX_BUSY is read at the first take, at every seam and at the last release."""
    case = ControlCase("ctx_busy_seam", seed=5300, guard=64)
    case.write(REG_GUARD, case.guard)
    rate, length = 3, 128
    spacing = (control.arm_lead(rate) + 2 * case.guard + control.drain_ticks(rate)
               + control.burst_ticks_ceil(length, rate))
    assert spacing == 8275
    entries = [entry(2000 + k * spacing, rate, length, 5) for k in range(6)]
    case.load_plan(entries)
    case.strobe()

    model = case.model()
    records = sorted(model.armed, key=lambda r: r.take_cycle)
    assert [r.ctx for r in records] == [0] * 6, [r.ctx for r in records]
    for before, after in zip(records, records[1:]):
        assert after.take_cycle == before.release_cycle, "entry %d taken in %d, released in %d" % (
            after.index, after.take_cycle, before.release_cycle)

    # sampled cycles: before the first take, the first take, every seam, the last release
    samples = [records[0].take_cycle - 50, records[0].take_cycle]
    samples += [r.take_cycle for r in records[1:]]
    samples += [records[-1].release_cycle - 20, records[-1].release_cycle]
    reads = [(sample, REG_CTX_BUSY_LO, model.ctx_busy(sample) & 0xFFFFFFFF) for sample in samples]
    reads.append((records[2].take_cycle - 100, REG_CTX_BUSY_HI, model.ctx_busy(records[2].take_cycle - 100) >> 32))
    for sample, addr, value in sorted(reads):
        case.read_at(addr, value, sample - READ_SAMPLE_DELAY)
    assert [model.ctx_busy(s) for s in samples] == [0] + [1] * 7 + [0]
    case.model_results = False
    return case


# WALK BACKLOG
CLUSTER = 1500
CLUSTER_VALID_EVERY = 25  # the rest carry modulation code 3, so the arm queue never fills


def case_walk_backlog():
    """A cluster of entries that keeps a frame's walk going past the next two strobes."""
    case = ControlCase("walk_backlog", seed=5400, guard=64)
    case.write(REG_GUARD, case.guard)
    invalid = entry(1000, 3, 128, 4, modulation=control.MOD_RESERVED)
    lone = entry(2000, 2, 128, 9)
    after = entry(9000, 3, 256, 20)
    entries = [invalid, invalid, lone, after]
    for k in range(CLUSTER):
        modulation = 0 if k % CLUSTER_VALID_EVERY == 0 else control.MOD_RESERVED
        entries.append(entry(control.FRAME_LEAD - 100, 3, 128, k % 32, modulation=modulation))
    case.load_plan(entries)
    first = case.strobe()
    strobes = [first, first + control.FRAME_LEAD // 2, first + control.FRAME_LEAD]
    for strobe in strobes[1:]:
        case.strobe(strobe)
    for frame in (1, 2, 3):
        case.burst(frame, 2, lone, esn0=20.0, timing=0.1, freq=0.01)
        case.burst(frame, 3, after, esn0=20.0, timing=-0.1, freq=-0.01)

    model = case.model()
    records = {(r.frame, r.index): r for r in model.records}
    assert all(records[(f, k)].status == control.DETECTED for f in (1, 2, 3) for k in (2, 3))
    assert not any(r.status == control.FRAME_ENDED for r in model.records)
    ended_late = [i for i in range(4, len(entries)) if records[(1, i)].status == control.LATE
                  and records[(1, i)].walk_cycle > strobes[2]]
    assert ended_late, "frame 1 finishes before the third strobe"

    # STATUS while frame 1 is still walked after the third strobe, then in frame 3's own walk
    probe = control.run(case.actions, case.detector, end_cycle=strobes[2] + 40)
    assert probe.draining() and probe.walk["frame"] == 1
    case.read_at(REG_STATUS, status_word(probe), strobes[2] + 40 - READ_SAMPLE_DELAY, STATUS_UNBANKED)
    frame2_walk = [r.walk_cycle for r in model.records if r.frame == 2]
    frame3_walk = [r.walk_cycle for r in model.records if r.frame == 3]
    middle = (min(frame2_walk) + max(frame2_walk)) // 2
    probe = control.run(case.actions, case.detector, end_cycle=middle)
    assert probe.walk["frame"] == 2
    case.read_at(REG_STATUS, status_word(probe), middle - READ_SAMPLE_DELAY, STATUS_UNBANKED)
    quiet = min(frame3_walk) + 200
    probe = control.run(case.actions, case.detector, end_cycle=quiet)
    assert probe.walk["frame"] == 3 and not probe.draining()
    case.read_at(REG_STATUS, status_word(probe), quiet - READ_SAMPLE_DELAY, STATUS_UNBANKED)
    case.model_results = False
    return case


CONTROL_CASES = {
    "dp_restart": case_dp_restart,
    "dp_restart_2m": case_dp_restart_2m,
    "host_meet": case_host_meet,
    "ctx_busy_seam": case_ctx_busy_seam,
    "walk_backlog": case_walk_backlog,
}
generate.CASES.update(CONTROL_CASES)
generate.GENERATED.extend(CONTROL_CASES)
