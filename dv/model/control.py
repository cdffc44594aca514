from dataclasses import dataclass, field

# SPECIFICATION CONSTANTS
FRAME_LEAD = 16384
ARM_LEADS = (2688, 1216, 512, 176)  # A(r) in ticks by rate code
A_MAX = ARM_LEADS[0]  # the walk's lookahead
ARM_MIN_LEAD = 64
ARM_STAGE_MIN_LEAD = ARM_MIN_LEAD // 2  # least lead when the arm stage takes an entry
ARM_QUEUE_DELAY = 2  # cycles from examination to the first cycle the arm stage may take the entry
ARM_QUEUE = 64
REPORT_LATENCY = 4096
RESTART_CYCLES = 344  # cycles after the datapath hold falls before the arm stage arms again
DP_HOLD_TAIL = 2  # cycles from a clear of DATAPATH_RESET to the fall of the datapath hold
WRITE_IN_FORCE = 2  # a write taken in cycle c is performed in c + 1 and holds from c + 2
NUM_CTX = 64
RECORD_SLOTS = 512
SEARCH_DEFAULT = 8
SEARCH_SETTLE = 8  # cycles from a SOB_SEARCH write to the first entry whose drain uses it
DRAIN_BASE = (5888, 3216, 1880, 1212)  # ticks by rate code
DRAIN_CREDIT = (15145, 5772, 1086, -1257)
DRAIN_TICKS_PER_STEP = 21
PLAN_ENTRIES = 4096
LEN_MIN = 128
LEN_MAX = 4096
OUT_PAGES = 1024
LLRS_PER_WORD = 16
WORDS_PER_PAGE = 64
PREAMBLE_LEN = 64
BITS_PER_SYMBOL = (2, 3, 4)  # QPSK, 8PSK, 16QAM
MOD_RESERVED = 3

DETECTED, MISSED, INVALID, LATE, NO_CONTEXT, FRAME_ENDED, ABORTED = range(7)
STATUS_NAMES = ["detected", "missed", "invalid", "late", "no free context", "frame ended", "aborted"]

PLAN_WINDOW = 0x10000
REG_GUARD = 0x0030
REG_PLAN_COMMIT = 0x0034
REG_CTRL = 0x0004
REG_SOB_SEARCH = 0x008C


def symbol_ticks(rate):
    """Symbol period in ticks, 125 D / 3 with D = 8 / 2^rate."""
    return 1000.0 / (3 << rate)


def burst_ticks_ceil(length, rate):
    return -(-(length * 1000) // (3 << rate))


def ceil_div(a, b):
    return -(-a // b)


def bits_per_symbol(modulation):
    return BITS_PER_SYMBOL[modulation]


def llr_count(entry):
    """LLRs of a burst's packet, (length - 64) x m."""
    return (entry.length - PREAMBLE_LEN) * bits_per_symbol(entry.modulation)


def pages_of(entry):
    """Soft-bit pages reserved at arming, the packet's LLRs rounded up to whole pages."""
    return ceil_div(ceil_div(llr_count(entry), LLRS_PER_WORD), WORDS_PER_PAGE)


def beats_of(entry):
    """Beats of a complete packet, descriptor included."""
    return 1 + ceil_div(llr_count(entry), LLRS_PER_WORD)


def arm_lead(rate):
    return ARM_LEADS[rate]


def drain_ticks(rate, search=SEARCH_DEFAULT):
    """Aperture close to context release, DRAIN(r, S)."""
    return DRAIN_BASE[rate] + max(0, DRAIN_TICKS_PER_STEP * search - DRAIN_CREDIT[rate])


@dataclass
class Entry:
    tick: int = 0
    offset: int = 0
    length: int = 0
    rate: int = 0
    modulation: int = 0
    bin: int = 0
    reserved: int = 0

    @staticmethod
    def from_words(words):
        w2 = words[2]
        offset = words[1] - (1 << 32) if words[1] & 0x80000000 else words[1]
        return Entry(tick=words[0], offset=offset, length=w2 & 0x1FFF, rate=(w2 >> 16) & 3,
                     modulation=(w2 >> 20) & 3, bin=(w2 >> 24) & 0x1F, reserved=words[3])

    def words(self):
        w2 = (self.length & 0x1FFF) | (self.rate << 16) | (self.modulation << 20) | (self.bin << 24)
        return [self.tick & 0xFFFFFFFF, self.offset & 0xFFFFFFFF, w2, self.reserved & 0xFFFFFFFF]


@dataclass
class Record:
    frame: int
    index: int
    status: int
    due_cycle: int
    ctx: int = 0
    dropped: int = 0
    entry: Entry = None
    frame_start: int = 0  # F in ticks
    open_tick: int = 0
    close_tick: int = 0
    walk_cycle: int = 0
    arm_cycle: int = None  # first cycle the arm stage may take the entry
    take_cycle: int = None  # cycle the arm stage took it
    ctx_taken: bool = False
    drain_cycle: int = None
    release_cycle: int = None
    departure: int = None
    measurement: dict = field(default_factory=dict)

    def key(self):
        return (self.due_cycle, self.frame, self.index)


class ControlModel:
    """Replays host actions and strobes cycle by cycle in the specification's terms.

    Time is counted in case cycles; the tick of a cycle is taken as twice the
    cycle, because only differences of ticks are observable.  The detector
    callback decides, for an armed entry, whether the burst is detected and
    returns its measurements.
    """

    def __init__(self, detector=None):
        self.detector = detector or (lambda record: None)
        self.banks = [[Entry() for _ in range(PLAN_ENTRIES)] for _ in range(2)]
        self.bank_count = [0, 0]
        self.bank_valid = [False, False]
        self.shadow = 0
        self.pending = None  # (bank, commit cycle)
        self.active = None
        self.guard = 64
        self.frame = 0
        self.last_strobe = None
        self.strobe_early = False
        self.records = []
        self.armed = []  # records that took a context and a record slot
        self.ctx_record = [None] * NUM_CTX  # holder of each context until its release
        self.released_to = -1  # last cycle the release process has been run for
        self.search_writes = []  # (cycle, SOB_SEARCH)
        self.queues = [[] for _ in range(4)]  # arm queue of each rate, head first
        self.last_take = -1  # last cycle the arm stage took an entry
        self.last_take_rate = None
        self.slot_holders = []  # entries that took a record slot at examination
        self.walk = None  # current walk state
        self.pending_walks = []
        self.slverr = []
        self.datapath_reset = False
        self.restart_cycle = None  # first cycle the arm stage arms again after a clear

    # TIME
    @staticmethod
    def tick(cycle):
        return 2 * cycle

    @staticmethod
    def first_cycle_at(tick):
        return ceil_div(tick, 2)

    # HOST ACTIONS
    def _chain(self):
        return ([self.walk] if self.walk is not None else []) + self.pending_walks

    def _protected(self):
        if self.pending is not None and self.pending[0] == self.shadow:
            return True
        return any(walk["draining"] and walk["bank"] == self.shadow for walk in self._chain())

    def draining(self):
        """STATUS bit 4: the engine still walks a frame whose successor's strobe was accepted."""
        return self.walk is not None and self.walk["draining"] and not self.walk.get("stopped")

    def write(self, cycle, addr, data):
        if addr >= PLAN_WINDOW:
            if self._protected():
                self.slverr.append((cycle, addr))
                return
            offset = (addr - PLAN_WINDOW) >> 2
            entry, word = offset >> 2, offset & 3
            words = self.banks[self.shadow][entry].words()
            words[word] = data & 0xFFFFFFFF
            self.banks[self.shadow][entry] = Entry.from_words(words)
        elif addr == REG_GUARD:
            self.guard = data & 0x3FFF
        elif addr == REG_SOB_SEARCH:
            self.search_writes.append((cycle, data & 0xFF))
        elif addr == REG_CTRL:
            if data & 1 and not self.datapath_reset:
                self._abort(cycle)
            if not data & 1 and self.datapath_reset:
                self.restart_cycle = cycle + DP_HOLD_TAIL + RESTART_CYCLES
            self.datapath_reset = bool(data & 1)
        elif addr == REG_PLAN_COMMIT:
            count = data & 0x1FFF
            if self._protected() or count > PLAN_ENTRIES:
                self.slverr.append((cycle, addr))
                return
            self.bank_count[self.shadow] = count
            self.pending = (self.shadow, cycle)

    def _abort(self, cycle):
        """Datapath reset: entries whose context is still held are aborted and the walk stops."""
        self._run_release(cycle)
        for record in self.ctx_record:
            if record is not None and record.status in (DETECTED, MISSED):
                record.status = ABORTED
                record.measurement = {}
        for walk in [self.walk] + self.pending_walks:
            if walk is not None:
                walk["stopped"] = True

    def _end_stopped(self, walk, frame_start, cycle):
        for index in range(walk["next"], self.bank_count[walk["bank"]]):
            self.records.append(Record(frame=walk["frame"], index=index, status=FRAME_ENDED,
                                       due_cycle=self.first_cycle_at(frame_start + 2 * REPORT_LATENCY),
                                       entry=self.banks[walk["bank"]][index], frame_start=walk["F"],
                                       walk_cycle=cycle))

    def strobe(self, cycle):
        """Frame strobe; the walk before this cycle must already have been run."""
        s = self.tick(cycle)
        if self.last_strobe is not None and s - self.last_strobe < FRAME_LEAD:
            self.strobe_early = True
            return
        self.last_strobe = s
        self.frame += 1
        frame_start = s + FRAME_LEAD

        # a commit in the strobe cycle waits for the next strobe
        bank = self.active
        if self.pending is not None and self.pending[1] < cycle:
            bank = self.pending[0]
            self.bank_valid[bank] = True
            self.pending = None
            if self.active is None:
                self.shadow = 1 - bank
            elif self.active != bank:
                self.shadow = self.active
        self.active = bank

        new_walk = None
        if bank is not None and self.bank_valid[bank]:
            new_walk = {"bank": bank, "frame": self.frame, "F": frame_start, "next": 0,
                        "start": cycle + 1, "last_w": None, "draining": False}
        old = self.walk
        if old is not None and old.get("stopped"):
            for walk in self._chain():
                self._end_stopped(walk, frame_start, cycle)
            old = None
            self.walk = None
            self.pending_walks = []
        if new_walk is not None and self.datapath_reset:
            new_walk["stopped"] = True
        if old is None or (old["next"] >= self.bank_count[old["bank"]] and not self.pending_walks):
            self.walk = new_walk
            self.pending_walks = []
            return

        # The frame before this one drains up to the new frame start, behind any frame still
        # draining ahead of it, and the new frame waits its turn.
        last = self._chain()[-1]
        last["draining"] = True
        last["end_F"] = frame_start
        last["end_cycle"] = cycle
        if new_walk is not None:
            self.pending_walks.append(new_walk)

    # WALK
    def entry_ticks(self, walk, entry):
        open_tick = walk["F"] + entry.tick - self.guard
        close_tick = walk["F"] + entry.tick + self.guard + burst_ticks_ceil(entry.length, entry.rate)
        return open_tick, close_tick

    def _next_examination(self):
        """Cycle of the walk's next step and what it is, or None while the walk waits for a strobe."""
        while self.walk is not None:
            walk = self.walk
            if walk.get("stopped"):
                return None
            count = self.bank_count[walk["bank"]]
            earliest = walk["start"] if walk["last_w"] is None else walk["last_w"] + 1
            if walk["next"] >= count:
                if walk["draining"]:
                    # A drain that ends at its last entry stops, as one that ends at an entry
                    # past the new frame start, in the cycle after its last examination.
                    self._finish_drain(max(earliest, walk["end_cycle"] + 1))
                    continue
                return None
            entry = self.banks[walk["bank"]][walk["next"]]
            open_tick, close_tick = self.entry_ticks(walk, entry)
            if walk["draining"] and open_tick >= walk["end_F"]:
                return max(earliest, walk["end_cycle"] + 1), "stop", entry, open_tick, close_tick
            w = max(earliest, self.first_cycle_at(open_tick - A_MAX))
            return w, "examine", entry, open_tick, close_tick
        return None

    def _next_take(self):
        """Cycle in which the arm stage next takes an entry, or None with every queue empty."""
        heads = [queue[0].arm_cycle for queue in self.queues if queue]
        if not heads:
            return None
        return max(self.last_take + 1, min(heads))

    def run_walk(self, until_cycle=None):
        """Run the walk and the arm stage over every cycle before until_cycle.

        In a cycle the arm stage acts before the walk. An entry taken in the cycle of an
        examination still counts towards its queue's occupancy (Where requests meet).
        """
        while True:
            step = self._next_examination()
            take = self._next_take()
            if take is not None and (step is None or take <= step[0]):
                if until_cycle is not None and take >= until_cycle:
                    return
                self._take(take)
                continue
            if step is None:
                return
            cycle, kind, entry, open_tick, close_tick = step
            if until_cycle is not None and cycle >= until_cycle:
                return
            if kind == "stop":
                self._finish_drain(cycle)
                continue
            walk = self.walk
            self._examine(walk, walk["next"], entry, cycle, open_tick, close_tick)
            walk["last_w"] = cycle
            walk["next"] += 1

    def _finish_drain(self, stop_cycle):
        """The old bank stops draining in stop_cycle; the next walk begins a cycle later."""
        walk = self.walk
        bank = walk["bank"]
        for index in range(walk["next"], self.bank_count[bank]):
            due_tick = walk["end_F"] + 2 * REPORT_LATENCY
            self.records.append(Record(frame=walk["frame"], index=index, status=FRAME_ENDED,
                                       due_cycle=self.first_cycle_at(due_tick),
                                       entry=self.banks[bank][index], frame_start=walk["F"],
                                       walk_cycle=stop_cycle))
        nxt = self.pending_walks.pop(0) if self.pending_walks else None
        if nxt is not None:
            nxt["start"] = max(nxt["start"], stop_cycle + 1)
        self.walk = nxt

    def _valid(self, walk, entry):
        if entry.modulation == MOD_RESERVED:
            return False
        if entry.length < LEN_MIN or entry.length > LEN_MAX:
            return False
        if entry.bin > 31:
            return False
        if entry.tick < self.guard:
            return False
        return True

    def departures(self):
        """Records in departure order; entries still waiting in an arm queue have no due cycle yet."""
        ordered = sorted((r for r in self.records if r.due_cycle is not None), key=Record.key)
        last = None
        for record in ordered:
            record.departure = record.due_cycle if last is None else max(record.due_cycle, last + 1)
            last = record.departure
        return ordered

    # CONTEXTS AND RECORD SLOTS
    def search_length(self, cycle):
        """SOB_SEARCH as seen by an entry the arm stage takes in cycle."""
        value = SEARCH_DEFAULT
        for write_cycle, data in self.search_writes:
            if write_cycle + SEARCH_SETTLE <= cycle:
                value = data
        return value

    def _run_release(self, until):
        """Release contexts up to and including cycle until, the lowest drained one each cycle."""
        cycle = self.released_to + 1
        while cycle <= until:
            drained = [ctx for ctx, record in enumerate(self.ctx_record)
                       if record is not None and record.drain_cycle <= cycle]
            if not drained:
                waiting = [record.drain_cycle for record in self.ctx_record if record is not None]
                if not waiting or min(waiting) > until:
                    break
                cycle = min(waiting)
                continue
            self.ctx_record[drained[0]].release_cycle = cycle
            self.ctx_record[drained[0]] = None
            cycle += 1
        self.released_to = max(self.released_to, until)

    def _store_full(self, w):
        """A slot is taken at examination and returned in the cycle after the record departs, or in
        the cycle after the arm stage rejects the entry."""
        if len(self.slot_holders) < RECORD_SLOTS:
            return False
        self.departures()
        held = 0
        for r in self.slot_holders:
            if r.take_cycle is None:
                held += 1
            elif not r.ctx_taken:
                held += r.take_cycle + 1 > w
            else:
                held += r.departure is None or r.departure + 1 > w
        return held >= RECORD_SLOTS

    def _empty_due(self, cycle):
        return self.first_cycle_at(self.tick(cycle) + A_MAX + 2 * REPORT_LATENCY)

    def _examine(self, walk, index, entry, w, open_tick, close_tick):
        record = Record(frame=walk["frame"], index=index, status=None, due_cycle=None, entry=entry,
                        frame_start=walk["F"], open_tick=open_tick, close_tick=close_tick,
                        walk_cycle=w)
        t_w = self.tick(w)
        if not self._valid(walk, entry):
            record.status = INVALID
        elif open_tick - t_w < ARM_MIN_LEAD:
            record.status = LATE
        elif self._queue_count(entry.rate, w) >= ARM_QUEUE or self._store_full(w):
            record.status = NO_CONTEXT
        self.records.append(record)
        if record.status is not None:
            record.due_cycle = self._empty_due(w)
            return
        record.arm_cycle = max(w + ARM_QUEUE_DELAY, self.first_cycle_at(open_tick - arm_lead(entry.rate)))
        self.queues[entry.rate].append(record)
        self.slot_holders.append(record)

    def _queue_count(self, rate, cycle):
        """Entries waiting in a rate's arm queue as an examination in cycle sees them."""
        taken_now = self.last_take == cycle and self.last_take_rate == rate
        return len(self.queues[rate]) + taken_now

    def _take(self, cycle):
        """The arm stage takes the due head with the earliest arm tick."""
        due = [queue for queue in self.queues if queue and queue[0].arm_cycle <= cycle]
        queue = min(due, key=lambda q: (q[0].open_tick - arm_lead(q[0].entry.rate), q[0].frame, q[0].index))
        record = queue.pop(0)
        self.last_take = cycle
        self.last_take_rate = record.entry.rate
        record.take_cycle = cycle
        self._run_release(cycle)
        free = [ctx for ctx in range(NUM_CTX) if self.ctx_record[ctx] is None]
        if self.datapath_reset or (self.restart_cycle is not None and cycle < self.restart_cycle):
            record.status = ABORTED
        elif record.open_tick - self.tick(cycle) < ARM_STAGE_MIN_LEAD:
            record.status = LATE
        elif not free:
            record.status = NO_CONTEXT
        if record.status is not None:
            record.due_cycle = self._empty_due(cycle)
            return
        ctx = free[0]
        record.ctx = ctx
        record.ctx_taken = True
        record.due_cycle = self.first_cycle_at(record.close_tick + 2 * REPORT_LATENCY)
        record.drain_cycle = self.first_cycle_at(record.close_tick
                                                 + drain_ticks(record.entry.rate, self.search_length(cycle)))
        measurement = self.detector(record)
        if measurement is None:
            record.status = MISSED
        else:
            record.status = DETECTED
            record.measurement = measurement
        self.ctx_record[ctx] = record
        self.armed.append(record)

    def ctx_busy(self, cycle):
        """CTX_BUSY_HI and CTX_BUSY_LO as one 64-bit mask of the contexts held in cycle."""
        mask = 0
        for record in self.armed:
            if record.take_cycle <= cycle and (record.release_cycle is None or cycle < record.release_cycle):
                mask |= 1 << record.ctx
        return mask

    def release_all(self):
        """Run the release process until every held context is free."""
        waiting = [record.drain_cycle for record in self.ctx_record if record is not None]
        if waiting:
            self._run_release(max(waiting) + NUM_CTX)

    # PACKETS
    def packets(self):
        """Detected bursts in order of burst end, dropped ones included."""
        detected = [r for r in self.records if r.status == DETECTED]
        detected.sort(key=lambda r: (r.measurement["end_tick"], r.frame, r.index))
        return detected

    # SOFT-BIT RESERVATIONS
    def hold_reservations(self, release, resume):
        """Dropped flags while the soft-bit sink is held low from cycle 0 up to release.

        No packet leaves while the sink is held, so no page comes back and reservations fail in
        the order the arm stage takes the entries once the free pages run out. From release on
        the reader gives pages back at its own pace, so no entry may be armed between release and
        resume, by which time every queued packet must have left. A missed burst returns its
        pages at a time the specification leaves open, and so does an aborted burst whose
        reservation would fail, and neither may be armed before release.
        """
        free = OUT_PAGES
        armed = sorted((r for r in self.records if r.take_cycle is not None and r.ctx_taken),
                       key=lambda r: r.take_cycle)
        for record in armed:
            assert not release <= record.take_cycle < resume, \
                "frame %d index %d armed while pages return" % (record.frame, record.index)
            if record.take_cycle >= resume:
                continue
            need = pages_of(record.entry)
            assert record.status != MISSED, "frame %d index %d missed while the sink is held" % (
                record.frame, record.index)
            assert not (record.status == ABORTED and need > free), \
                "frame %d index %d aborted with a failing reservation" % (record.frame, record.index)
            if need <= free:
                free -= need
            else:
                record.dropped = 1
        return free

    def reservation_peak(self, cycles_per_beat):
        """Most pages that can be reserved at once with a sink that keeps up, for the no-drop check.

        A packet is taken as complete at its context's release, later than its last LLR, and the
        reader as sending one beat every cycles_per_beat cycles in order of completion, so each
        reservation is held at least as long as it is in the block.
        """
        armed = [r for r in self.records if r.ctx_taken and r.status in (DETECTED, MISSED)]
        events = []
        reader = 0
        for record in sorted(armed, key=lambda r: r.drain_cycle):
            if record.status == DETECTED:
                reader = max(reader, record.drain_cycle) + cycles_per_beat * beats_of(record.entry)
                end = reader
            else:
                end = record.drain_cycle
            events += [(record.take_cycle, pages_of(record.entry)), (end + 1, -pages_of(record.entry))]
        peak = held = 0
        for _, pages in sorted(events, key=lambda e: (e[0], e[1])):
            held += pages
            peak = max(peak, held)
        return peak


def run(actions, detector=None, end_cycle=None):
    """Replay host.txt actions; returns the model with its records ordered by departure."""
    model = ControlModel(detector)
    # A plain write may be taken up to two cycles after its own, which the cases keep clear of.
    # An exact one is taken in its own cycle and applied where the register holds it.
    actions = [(a[0] + WRITE_IN_FORCE, "write") + tuple(a[2:]) if a[1] == "write_at" else a for a in actions]
    for action in sorted(actions, key=lambda a: a[0]):
        cycle, kind = action[0], action[1]
        model.run_walk(cycle)
        if kind == "write":
            model.write(cycle, action[2], action[3])
        elif kind == "meet":
            model.write(cycle, action[2], action[4])
        elif kind == "strobe":
            model.strobe(cycle)
    model.run_walk(end_cycle)
    model.release_all()
    return model
