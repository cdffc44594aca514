import heapq

TICK_MOD = 1 << 48
FRAME_LEAD = 16384
ARM_LEAD = (2688, 1216, 512, 176)  # A(r) in ticks by rate code
ARM_LEAD_MAX = ARM_LEAD[0]
ARM_MIN_LEAD = 64
ARM_QUEUE = 64
REPORT_LATENCY = 4096
NUM_CTX = 64
RECORD_FIFO_DEPTH = 512
RECORD_SLOTS = 512
SEARCH_DEFAULT = 8
# drain ticks after the close: DRAIN_BASE[r] + max(0, DRAIN_STEP x search - DRAIN_CREDIT[r])
DRAIN_BASE = (5888, 3216, 1880, 1212)
DRAIN_CREDIT = (15145, 5772, 1086, -1257)
DRAIN_STEP = 21
RESTART_CYCLES = 344  # cycles after the datapath reset ends in which every entry taken is aborted
ARM_DELAY = 2  # arm stage to arm broadcast, cycles
QUEUE_DELAY = 2  # examination to the first cycle the arm stage may take the entry

DETECTED, MISSED, INVALID, LATE, NO_CONTEXT, FRAME_ENDED, ABORTED = range(7)
MOD_RSVD = 3  # modulation code of an invalid entry


def duration_ticks(length, rate):
    # ceil(N x 125 D / 3) with D = 8 / 2^rate
    num = length * 1000
    den = 3 * (1 << rate)
    return -(-num // den)


def drain_ticks(rate, search):
    return DRAIN_BASE[rate] + max(0, DRAIN_STEP * search - DRAIN_CREDIT[rate])


def word2(length, rate, modulation, bin_):
    return (length & 0x1FFF) | (rate << 16) | (modulation << 20) | (bin_ << 24)


def stub_measurements(frame, index):
    """What the stub datapath reports for an armed entry; the testbench computes the same."""
    h = (frame * 7919 + index * 104729) & 0xFFFFFFFF
    detected = (h % 5) != 0
    dropped = (h % 7) == 3
    arrival = ((h >> 3) & 0x3FFF) - 0x2000
    freq = ((h * 2654435761) & 0xFFFFFFFF)
    if freq >= 1 << 31:
        freq -= 1 << 32
    power = ((h >> 5) & 0x7FF) - 0x400
    esn0 = ((h >> 7) & 0x3FF) - 0x80
    return detected, dropped, arrival, freq, power, esn0


def record_word(frame, index, ctx, status, dropped=0, arrival=0, freq=0, power=0, esn0=0):
    w = 0
    w |= (frame & 0xFFFF) << 111
    w |= (index & 0xFFF) << 99
    w |= (ctx & 0x3F) << 93
    w |= (status & 0xF) << 89
    w |= (dropped & 1) << 88
    w |= (arrival & 0xFFFFFF) << 64
    w |= (freq & 0xFFFFFFFF) << 32
    w |= (power & 0xFFFF) << 16
    w |= esn0 & 0xFFFF
    return w


class Entry:
    def __init__(self, tick=0, offset=0, length=0, rate=0, modulation=0, bin_=0):
        self.tick = tick
        self.offset = offset
        self.length = length
        self.rate = rate
        self.modulation = modulation
        self.bin = bin_
        self.written = set()


class Walk:
    def __init__(self, bank, frame, start, entries, blocked):
        self.bank = bank
        self.frame = frame
        self.start = start  # F, unbounded ticks
        self.entries = entries
        self.idx = 0
        self.blocked = blocked


class Model:
    """Steps one cycle at a time. Ticks are kept unbounded; the RTL sees them modulo 2^48."""

    def __init__(self, tick0=0, guard=64, slots=RECORD_SLOTS):
        self.tick0 = tick0
        self.slots = slots
        self.search = SEARCH_DEFAULT
        self.slot_free_at = []  # cycles from which returned slots may be taken again
        self.slots_used = 0
        self.drain = [0] * NUM_CTX  # drain tick of each held context
        self.exam_cycle = [0] * NUM_CTX
        self.releases = []  # (cycle, ctx)
        self.release_of = [[None] for _ in range(NUM_CTX)]
        self.cycle = 0
        self.guard = guard
        self.guard_next = guard
        self.shadow = [[Entry() for _ in range(4096)] for _ in range(2)]
        self.bank_valid = [False, False]
        self.bank_count = [0, 0]
        self.bank_snapshot = [None, None]
        self.active = 0
        self.pending = False
        self.frame = 0
        self.last_strobe = None
        self.strobe_early = False
        self.cur = None
        self.waiting = []  # frames strobed while the walk was behind, oldest first
        self.held = [False] * NUM_CTX
        self.held_since = [0] * NUM_CTX
        self.busy = []  # (cycle, mask) whenever the contexts held change
        self.pending_records = []  # heap of (due_cycle, frame, index, seq, payload)
        self.seq = 0
        self.range_queue = []
        self.departures = []  # (cycle, word, ctx)
        self.arms = []  # (cycle of broadcast, ctx, frame, index, sched, open, close)
        self.queues = [[] for _ in range(4)]  # waiting entries of each rate, in examination order
        self.takes = []  # (cycle, rate, frame, index, arm cycle) of every entry the arm stage took
        self.rises = []  # cycles at which the datapath reset rose
        self.dp_bit = False
        self.dp_low_until = 1  # dp_rst_n is low through this cycle
        self.dp_low_from = 0
        self.pending_commit = None

    # TIME
    def tick(self, cycle=None):
        return self.tick0 + 2 * (self.cycle if cycle is None else cycle)

    def due_cycle(self, due_tick):
        return max(0, -(-(due_tick - self.tick0) // 2))

    def dp_low(self):
        return self.dp_low_from <= self.cycle <= self.dp_low_until

    def restarting(self):
        """The datapath reset is in force or ended fewer than RESTART_CYCLES cycles ago."""
        return self.dp_low_from <= self.cycle <= self.dp_low_until + RESTART_CYCLES

    # HOST REQUESTS, applied in the cycle they are presented
    def protected(self):
        draining_shadow = self.cur is not None and self.cur.bank != self.active
        return self.pending or draining_shadow

    def write(self, entry, word, data):
        if self.protected():
            return True
        e = self.shadow[1 - self.active][entry]
        e.written.add(word)
        if word == 0:
            e.tick = data
        elif word == 1:
            e.offset = data
        elif word == 2:
            e.length = data & 0x1FFF
            e.rate = (data >> 16) & 3
            e.modulation = (data >> 20) & 3
            e.bin = (data >> 24) & 0x1F
        return False

    def read(self, entry, word):
        bank = (1 - self.cur.bank) if self.cur is not None else (1 - self.active)
        e = self.shadow[bank][entry]
        return [e.tick, e.offset, word2(e.length, e.rate, e.modulation, e.bin), 0][word]

    def commit(self, count):
        if self.protected() or count > 4096:
            return True
        b = 1 - self.active
        self.pending_commit = (b, count)
        return False

    def set_dp(self, value):
        if value and not self.dp_bit:
            self.rises.append(self.cycle)
            self.dp_low_from = self.cycle
            self.dp_low_until = 1 << 62
        if not value and self.dp_bit:
            self.dp_low_until = self.cycle + 1
        self.dp_bit = value

    # RECORDS
    def add_record(self, due_tick, frame, index, payload):
        heapq.heappush(self.pending_records,
                       (self.due_cycle(due_tick), frame, index, self.seq, payload))
        self.seq += 1

    # WALK
    def open_tick(self, walk, e):
        return walk.start + e.tick - self.guard

    def examine(self, walk, e):
        if not {0, 1, 2} <= e.written:
            raise SystemExit('the walk reaches entry %d, which the host never wrote' % walk.idx)
        t = self.tick()
        open_ = self.open_tick(walk, e)
        index = walk.idx
        if (e.modulation == MOD_RSVD or e.length < 128 or e.length > 4096 or e.tick < self.guard):
            status = INVALID
        elif open_ - t < ARM_MIN_LEAD:
            status = LATE
        else:
            self.slots_used -= sum(1 for c in self.slot_free_at if c <= self.cycle)
            self.slot_free_at = [c for c in self.slot_free_at if c > self.cycle]
            room = len(self.queues[e.rate]) < ARM_QUEUE and self.slots_used < self.slots
            status = DETECTED if room else NO_CONTEXT
        if status != DETECTED:
            self.add_record(t + ARM_LEAD_MAX + 2 * REPORT_LATENCY, walk.frame, index,
                            ('reject', status))
            return
        self.slots_used += 1
        arm_tick = open_ - ARM_LEAD[e.rate]
        arm_cycle = max(self.cycle + QUEUE_DELAY, self.due_cycle(arm_tick))
        self.queues[e.rate].append((arm_tick, walk.frame, index, walk.start, e, arm_cycle, open_,
                                   self.guard))

    def arm_stage(self, restarting):
        """Takes the earliest due head of the four queues, ties to the lower frame and index."""
        heads = [(q[0][0], q[0][1], q[0][2], r) for r, q in enumerate(self.queues)
                 if q and q[0][5] <= self.cycle]
        if not heads:
            return
        rate = min(heads)[3]
        arm_tick, frame, index, start, e, arm_cycle, open_, guard = self.queues[rate].pop(0)
        self.takes.append((self.cycle, rate, frame, index, arm_cycle))
        t = self.tick()
        free = [c for c in range(NUM_CTX) if not self.held[c]]
        if restarting:
            status = ABORTED
        elif open_ - t < ARM_MIN_LEAD // 2:
            status = LATE
        elif not free:
            status = NO_CONTEXT
        else:
            status = DETECTED
        if status != DETECTED:
            self.slot_free_at.append(self.cycle + 1)
            self.add_record(t + ARM_LEAD_MAX + 2 * REPORT_LATENCY, frame, index, ('reject', status))
            return
        ctx = free[0]
        self.held[ctx] = True
        self.held_since[ctx] = self.cycle
        sched = start + e.tick
        close = sched + guard + duration_ticks(e.length, e.rate)
        self.drain[ctx] = close + drain_ticks(e.rate, self.search)
        self.arms.append((self.cycle + ARM_DELAY, ctx, frame, index, sched, open_, close))
        self.release_of[ctx] = [None]  # filled in with the release cycle
        self.add_record(close + 2 * REPORT_LATENCY, frame, index,
                        ('ctx', ctx, self.cycle, self.release_of[ctx]))

    def end_range(self, walk, first, due_tick):
        for i in range(first, len(walk.entries)):
            self.add_record(due_tick, walk.frame, i, ('ended',))

    def step(self, strobe):
        """One cycle: walk, strobe, departures. Host requests are applied before this call."""
        t = self.tick()
        dp_low = self.dp_low()
        examined = False
        drain_stop = False

        # release: the lowest-numbered held context whose drain tick has come, free from now
        drained = [c for c in range(NUM_CTX) if self.held[c] and t >= self.drain[c]]
        if drained:
            c = drained[0]
            self.held[c] = False
            self.release_of[c][0] = self.cycle
            self.releases.append((self.cycle, c))

        # walk
        cur = self.cur
        nxt = self.waiting[0] if self.waiting else None
        if cur is not None:
            if dp_low:
                cur.blocked = True
            remaining = cur.idx < len(cur.entries)
            if nxt is not None:
                if not remaining or cur.blocked:
                    drain_stop = True
                elif self.open_tick(cur, cur.entries[cur.idx]) >= nxt.start:
                    drain_stop = True
            if not drain_stop and remaining and not cur.blocked:
                e = cur.entries[cur.idx]
                if t >= self.open_tick(cur, e) - ARM_LEAD_MAX:
                    self.examine(cur, e)
                    cur.idx += 1
                    examined = True
        for w in self.waiting:
            w.blocked = w.blocked or dp_low

        self.arm_stage(self.restarting())
        mask = sum(1 << c for c in range(NUM_CTX) if self.held[c])
        if not self.busy or self.busy[-1][1] != mask:
            self.busy.append((self.cycle, mask))

        # strobe
        accepted = False
        if strobe:
            if self.last_strobe is None or t - self.last_strobe >= FRAME_LEAD:
                accepted = True
            else:
                self.strobe_early = True
        job = None
        if accepted:
            self.last_strobe = t
            self.frame += 1
            bank = (1 - self.active) if self.pending else self.active
            if self.pending:
                self.active = 1 - self.active
                self.pending = False
            entries = list(self.bank_snapshot[bank]) if self.bank_valid[bank] else []
            job = Walk(bank, self.frame, t + FRAME_LEAD, entries, dp_low)

        # A strobe that finds two frames waiting moves the walk on as if it had reached the
        # next frame start. FRAME_LEAD, A_max and banks of 4,096 entries never let that happen.
        if job is not None and len(self.waiting) == 2:
            drain_stop = True
        remaining = cur is not None and cur.idx < len(cur.entries)
        if drain_stop:
            self.end_range(cur, cur.idx, nxt.start + 2 * REPORT_LATENCY)
            self.cur = self.waiting.pop(0)
        if job is not None:
            if self.waiting or drain_stop:
                self.waiting.append(job)
            elif remaining and (cur.blocked or dp_low):
                self.end_range(cur, cur.idx, job.start + 2 * REPORT_LATENCY)
                self.cur = job
            elif remaining:
                self.waiting.append(job)
            else:
                self.cur = job

        # commit takes effect at the end of the cycle, after the strobe's swap
        pc = self.pending_commit
        if pc is not None:
            b, count = pc
            self.bank_valid[b] = True
            self.bank_count[b] = count
            self.bank_snapshot[b] = [_copy(self.shadow[b][i]) for i in range(count)]
            self.pending = True
            self.pending_commit = None

        # departure
        if self.pending_records and self.pending_records[0][0] <= self.cycle:
            due, frame, index, _, payload = heapq.heappop(self.pending_records)
            self.depart(frame, index, payload)

        self.guard = self.guard_next
        self.cycle += 1

    def depart(self, frame, index, payload):
        d = self.cycle
        if payload[0] == 'reject':
            word = record_word(frame, index, 0, payload[1])
            ctx = None
        elif payload[0] == 'ended':
            word = record_word(frame, index, 0, FRAME_ENDED)
            ctx = None
        else:
            ctx, w, released = payload[1], payload[2], payload[3][0]
            if released is None or released > d - 4:
                raise SystemExit('record of context %d departs before its release' % ctx)
            # held from the examination up to the cycle before the release
            aborted = any(w < a < released for a in self.rises)
            det, drop, arr, freq, pwr, esn0 = stub_measurements(frame & 0xFFFF, index)
            if aborted:
                word = record_word(frame, index, ctx, ABORTED)
            elif det:
                word = record_word(frame, index, ctx, DETECTED, int(drop), arr, freq, pwr, esn0)
            else:
                word = record_word(frame, index, ctx, MISSED)
            self.slot_free_at.append(d + 1)
        self.departures.append((d, word, ctx))


def _copy(e):
    c = Entry()
    c.__dict__.update(e.__dict__)
    c.written = set(e.written)
    return c
