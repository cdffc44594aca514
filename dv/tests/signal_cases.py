import math
import os
import sys

import numpy as np

# Loaded by generate.py after measure_cases, whose file writer it uses.
generate = sys.modules.get("generate") or sys.modules["__main__"]
measure_cases = sys.modules["measure_cases"]
control = generate.control
receiver = generate.receiver
waveform = generate.waveform
entry = generate.entry
offset_word = generate.offset_word
REG_GUARD = generate.REG_GUARD

QPSK, PSK8, QAM16 = range(3)


# HOLD BUFFER AT A WIDE GUARD
def case_hold_guard_wide():
    """Two noiseless 16 Msym/s bursts at GUARD 5,000, one 4,000 ticks early and one 4,000 ticks late.

    The early burst is found near the start of its aperture, so the loops are done with it long
    before select stops writing the context's wideband samples at the close.
    """
    case = generate.Case("hold_guard_wide", seed=6100, guard=5000, noise_rms=0.0)
    case.write(REG_GUARD, case.guard)
    rate = 3
    period = waveform.symbol_ticks(rate)
    early = entry(5000, rate, 128, 10)
    late = entry(40000, rate, 200, 21, offset_word(-0.3e6))
    case.load_plan([early, late])
    case.strobe()
    case.burst(1, 0, early, timing=-4000 / period, freq=0.0, amplitude=300.0)
    case.burst(1, 1, late, timing=4000 / period, freq=0.03, amplitude=300.0)

    # Without noise the Es/N0 reading stops at the loops' symbol floor.
    case.unchecked = {"esn0"}
    return case


# LLR SCALE
LLR_ESN0 = 8.0  # dB, 16QAM at Eb/N0 2 dB
LLR_BURSTS = 8  # per modulation
LLR_LENGTH = 400
LLR_WIDE_SHARDS = 10  # the same case on other seeds, 80 bursts of each modulation


def ideal_symbols(samples, burst):
    """Data symbols of a receiver that knows the burst's carrier, phase, timing and amplitude.

    The matched filter runs on the ADC samples at the burst's own carrier and symbol centres,
    so each output is the sent symbol plus the channel's noise through the filter.
    """
    period = waveform.symbol_ticks(burst.rate)
    first = burst.arrival + control.PREAMBLE_LEN * period
    count = burst.length - control.PREAMBLE_LEN
    out = receiver.select(samples, burst.carrier(), first, period, count, spacing=period)
    return out * np.exp(-1j * burst.phase) / burst.amplitude


def write_llr_files(case, out_dir, samples, estimates):
    """llr_ideal.txt: the ideal receiver's symbols and the channel's N0 of every burst, and
    model_llr.txt: the model's LLRs on the same samples, for the judge to print."""
    with open(os.path.join(out_dir, "llr_ideal.txt"), "w") as f:
        for (frame, index), burst in sorted(case.bursts.items()):
            n0 = 10 ** (-waveform.esn0_db(burst, case.noise_rms) / 10)
            symbols = ideal_symbols(samples, burst)
            values = " ".join("%.5f %.5f" % (s.real, s.imag) for s in symbols)
            f.write("%d %d %d %.6e %d %s\n" % (frame, index, burst.modulation, n0, len(symbols), values))
    with open(os.path.join(out_dir, "model_llr.txt"), "w") as f:
        for key in sorted(case.bursts):
            result = estimates.get(key)
            if result is None or "llr" not in result:
                continue
            llrs = ",".join(str(int(value)) for value in result["llr"])
            f.write("%d %d %d %s\n" % (key[0], key[1], len(result["llr"]), llrs))


def case_llr_scale(name="llr_scale", seed=6200):
    """Eight 400-symbol bursts of each modulation at 16 Msym/s and Es/N0 8 dB on their planned
    carriers and ticks, with the reset registers, for the scale of the LLRs."""
    case = generate.Case(name, seed=seed, guard=64)
    case.write(REG_GUARD, case.guard)
    rate = 3
    modulations = [QPSK, PSK8, QAM16] * LLR_BURSTS
    entries = [entry(3000 + 600 * (k // 8), rate, LLR_LENGTH, k, modulation=m) for k, m in enumerate(modulations)]
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=LLR_ESN0, timing=0.0, freq=0.0)

    # Decisions at this level carry errors, and the 8PSK and 16QAM readings of Es/N0 lie above
    # the channel's, so the records are held to the model's reading as in the accuracy cases.
    case.llr_check = "none"
    case.packet_order = "free"
    case.symbol_files = True
    case = measure_cases.measured(case, model_esn0=True)
    finish = case.finish

    def finish_llr(out_dir):
        result = finish(out_dir)
        write_llr_files(case, out_dir, result[1], result[2])
        return result

    case.finish = finish_llr
    return case


# SYMBOL FLOOR OVER THE WHOLE RANGE
FLOOR_GUARD = 200
FLOOR_LEVELS = (100.0, 900.0)  # RMS ADC steps
FLOOR_ON_AIR = 1000.0  # the levels of the two bursts on air add up to no more, so no sample clips
FLOOR_BIN_SPACING = 2  # bins between bursts on air
BIN_HALF_WIDTH = 10.4e6  # Hz

# Length classes: lengths, bursts of each rate in a shard, shards. Long bursts get shards of their
# own with one burst of each rate, so a shard stays near five minutes on one core.
FLOOR_CLASSES = (((128, 768), 4, 84), ((768, 4096), 1, 40))


def floor_reach(rate):
    """Largest planned offset in Hz: the burst's spectrum stays inside its bin at the full offset,
    and 16 Msym/s keeps close to the centre."""
    return max(0.5e6, 0.5 * (BIN_HALF_WIDTH - 0.7 * waveform.symbol_rate(rate)))


def log_uniform_length(lengths):
    return lambda rng: int(round(math.exp(rng.uniform(*np.log(lengths)))))


def floor_bursts(seed, per_rate, draw_length):
    """Random noiseless QPSK bursts of one shard: rate, length, level, offset, timing, planned offset
    and the seed of their bits and phase."""
    rng = np.random.default_rng(seed)
    bursts = []
    for rate in range(4):
        for _ in range(per_rate):
            length = draw_length(rng)
            level = math.exp(rng.uniform(*np.log(FLOOR_LEVELS)))
            bursts.append({"rate": rate, "length": length, "level": level,
                           "freq": rng.uniform(-0.1, 0.1), "timing": rng.uniform(-0.5, 0.5),
                           "planned": rng.uniform(-floor_reach(rate), floor_reach(rate)),
                           "seed": int(rng.integers(1 << 31))})
    order = rng.permutation(len(bursts))
    return [bursts[k] for k in order], rng


def floor_span(burst, guard):
    """Ticks from the first of a burst's span to its plan tick, and the whole span. A span covers
    the aperture and the pulse tails on both sides."""
    period = waveform.symbol_ticks(burst["rate"])
    lead = guard + (waveform.PULSE_SPAN + 1) * period
    return lead, 2 * guard + (burst["length"] + 2 * waveform.PULSE_SPAN + 2) * period


def place_two_lanes(bursts, rng, guard, start):
    """Plan ticks and bins with at most two bursts on air, one on each lane.

    A burst takes the lane that frees first and waits there until every burst of the other lane
    that would overlap it leaves room under FLOOR_ON_AIR.
    """
    lanes = [[], []]  # (first tick, last tick, level, bin) of the bursts on each lane
    placed = []
    for burst in bursts:
        lead, span = floor_span(burst, guard)
        lane = min((0, 1), key=lambda k: lanes[k][-1][1] if lanes[k] else start)
        first = lanes[lane][-1][1] + 1 if lanes[lane] else start
        while True:
            clash = [b for b in lanes[1 - lane] if b[0] <= first + span and first <= b[1]
                     and b[2] + burst["level"] > FLOOR_ON_AIR]
            if not clash:
                break
            first = max(b[1] for b in clash) + 1
        neighbours = [b[3] for b in lanes[1 - lane] if b[0] <= first + span and first <= b[1]]
        bins = [k for k in range(32)
                if all(min((k - n) % 32, (n - k) % 32) >= FLOOR_BIN_SPACING for n in neighbours)]
        bin = int(rng.choice(bins))
        lanes[lane].append((first, first + span, burst["level"], bin))
        placed.append((int(math.ceil(first + lead)), bin, burst))
    return sorted(placed, key=lambda p: p[0])


def check_on_air(placed, guard):
    """Refuses a plan with more than two bursts on air, two closer than FLOOR_BIN_SPACING bins or
    levels on air over FLOOR_ON_AIR."""
    spans = []
    for tick, bin, burst in placed:
        lead, span = floor_span(burst, guard)
        spans.append((tick - lead, tick - lead + span, bin, burst["level"]))
    for k, (first, last, bin, level) in enumerate(spans):
        others = [s for j, s in enumerate(spans) if j != k and s[0] <= last and first <= s[1]]
        for other in others:
            distance = min((bin - other[2]) % 32, (other[2] - bin) % 32)
            assert distance >= FLOOR_BIN_SPACING, "bursts on air %d bins apart" % distance
            assert level + other[3] <= FLOOR_ON_AIR + 1e-6, "levels on air add up to %.1f" % (level + other[3])
            assert all(not (s[0] <= other[1] and other[0] <= s[1]) for s in others if s is not other), \
                "three bursts on air"


def floor_case(name, seed, placed):
    """A case of noiseless QPSK bursts at the given plan ticks and bins, with bursts.txt."""
    case = generate.Case(name, seed=seed, guard=FLOOR_GUARD, noise_rms=0.0)
    case.write(REG_GUARD, case.guard)
    check_on_air(placed, case.guard)
    entries = [entry(tick, b["rate"], b["length"], bin, offset_word(b["planned"])) for tick, bin, b in placed]
    case.load_plan(entries)
    case.strobe()

    # Every burst draws its bits and phase from its own seed, so a burst can be sent again alone.
    case_rng = case.rng
    for index, (e, (_, _, b)) in enumerate(zip(entries, placed)):
        case.rng = np.random.default_rng(b["seed"])
        case.burst(1, index, e, timing=b["timing"], freq=b["freq"], amplitude=b["level"])
    case.rng = case_rng

    # Without noise the readings of Es/N0 stop at the symbol floor, which this case measures.
    case.unchecked = {"esn0"}
    case.packet_order = "free"
    case.symbol_files = True
    case.model_results = False
    finish = case.finish

    def finish_floor(out_dir):
        result = finish(out_dir)

        # The generator writes the symbol files after the model's results, which this case leaves out.
        case.write_symbols(out_dir, result[0].packets(), {})
        with open(os.path.join(out_dir, "bursts.txt"), "w") as f:
            for index, (e, (tick, bin, b)) in enumerate(zip(entries, placed)):
                f.write("%d %d %d %d %.1f %.4f %.3f %.0f %d %d %d\n" % (
                    1, index, e.rate, e.length, b["level"], b["freq"], b["timing"], b["planned"], bin, b["seed"],
                    tick))
        return result

    case.finish = finish_floor
    return case


# SYMBOL FLOOR BESIDE A CLOSE NEIGHBOUR
# The neighbour's rate, level, offset and timing left the burst's MER within 0.3 dB in every trial
# (none at all, a far bin, 100 to 850 steps, 2 and 8 Msym/s), while the data and phase drawn from
# the seed moved it by 9 dB; the seed is the lowest of those tried.
CLOSE_BURST = {"rate": 3, "length": 204, "bin": 2, "planned": 0.5e6, "level": 141.0, "timing": -0.306,
               "freq": 0.0825, "tick": 2000}
CLOSE_NEIGHBOUR = {"rate": 3, "length": 300, "bin": 0, "planned": -0.5e6, "level": 300.0, "timing": 0.2,
                   "freq": -0.05, "tick": 2300}


def case_symbol_floor_close(name="symbol_floor_close", seed=7408, burst=None, neighbour=None):
    """A noiseless 16 Msym/s QPSK burst 0.306 symbol early and 8.25% of the symbol rate above its
    planned carrier, with a noiseless burst on air two bins away, for the symbol floor.

    burst and neighbour change fields of the two bursts for a study, and neighbour False leaves
    the second burst out.
    """
    case = generate.Case(name, seed=seed, guard=FLOOR_GUARD, noise_rms=0.0)
    case.write(REG_GUARD, case.guard)
    bursts = [dict(CLOSE_BURST, **(burst or {}))]
    if neighbour is not False:
        bursts.append(dict(CLOSE_NEIGHBOUR, **(neighbour or {})))
    bursts.sort(key=lambda b: b["tick"])
    entries = [entry(b["tick"], b["rate"], b["length"], b["bin"], offset_word(b["planned"])) for b in bursts]
    case.load_plan(entries)
    case.strobe()
    for index, (e, b) in enumerate(zip(entries, bursts)):
        case.burst(1, index, e, timing=b["timing"], freq=b["freq"], amplitude=b["level"])

    # Without noise the readings of Es/N0 stop at the symbol floor, which this case measures.
    case.unchecked = {"esn0"}
    case.packet_order = "free"
    case.symbol_files = True
    return case


def case_symbol_floor_wide(shard):
    """One shard of noiseless QPSK bursts over the specification's range for the symbol floor."""
    first = 0
    for lengths, per_rate, shards in FLOOR_CLASSES:
        if shard < first + shards:
            break
        first += shards
    bursts, rng = floor_bursts(7300 + shard, per_rate, log_uniform_length(lengths))
    placed = place_two_lanes(bursts, rng, FLOOR_GUARD, 2000)
    return floor_case("symbol_floor_wide_%d" % shard, 7200 + shard, placed)


# SYMBOL FLOOR SEARCH
# The list holds groups of bursts that are on air together, written by floor_search.py round by
# round. Each round's groups fill shards of their own, so a new round leaves the earlier shards as
# they were.
FLOOR_SEARCH_LIST = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases", "symbol_floor_search.txt")
FLOOR_SEARCH_GROUPS = 8  # groups in a shard


def read_floor_search(path=FLOOR_SEARCH_LIST):
    """Shards of the search list as (round, groups), each group a list of burst dicts with the plan
    tick relative to the group's first burst and the burst it was varied from."""
    rounds = {}
    if not os.path.exists(path):
        return []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split()
            if len(fields) != 12:
                raise ValueError("%s line %d: unreadable" % (path, number))
            burst = {"rate": int(fields[3]), "length": int(fields[4]), "level": float(fields[5]),
                     "freq": float(fields[6]), "timing": float(fields[7]), "planned": float(fields[8]),
                     "bin": int(fields[9]), "seed": int(fields[10]), "start": int(fields[11]),
                     "parent": fields[2]}
            groups = rounds.setdefault(int(fields[0]), {})
            groups.setdefault(int(fields[1]), []).append(burst)
    shards = []
    for number in sorted(rounds):
        groups = [rounds[number][g] for g in sorted(rounds[number])]
        shards += [(number, groups[k:k + FLOOR_SEARCH_GROUPS]) for k in range(0, len(groups), FLOOR_SEARCH_GROUPS)]
    return shards


def case_symbol_floor_search(shard):
    """One shard of the search around the lowest bursts, its groups one after another."""
    placed = []
    cursor = 2000
    for group in read_floor_search()[shard][1]:
        spans = [floor_span(b, FLOOR_GUARD) for b in group]
        base = int(math.ceil(max(cursor + lead - b["start"] for b, (lead, _) in zip(group, spans))))
        for b, (lead, span) in zip(group, spans):
            tick = base + b["start"]
            placed.append((tick, b["bin"], b))
            cursor = max(cursor, tick - lead + span + 1)
    placed.sort(key=lambda p: p[0])
    return floor_case("symbol_floor_search_%d" % shard, 7600 + shard, placed)


# SYMBOL FLOOR ON THE SHORTEST BURSTS
# The shortest bursts of the range read the lowest MER at every rate, and the spread comes mainly
# from each burst's data and carrier phase, so this family draws many of them.
FLOOR_SHORT_SHARDS = 100
FLOOR_SHORT_PER_RATE = 8  # bursts of each rate in a shard, 3,200 in all
FLOOR_SHORT_LENGTHS = (128, 160)


def case_symbol_floor_short(shard):
    """One shard of noiseless QPSK bursts of 128 to 160 symbols for the symbol floor."""
    bursts, rng = floor_bursts(8300 + shard, FLOOR_SHORT_PER_RATE,
                               lambda rng: int(rng.integers(FLOOR_SHORT_LENGTHS[0], FLOOR_SHORT_LENGTHS[1] + 1)))
    placed = place_two_lanes(bursts, rng, FLOOR_GUARD, 2000)
    return floor_case("symbol_floor_short_%d" % shard, 8200 + shard, placed)


# TABLES
SIGNAL_CASES = {
    "hold_guard_wide": case_hold_guard_wide,
    "llr_scale": case_llr_scale,
    "symbol_floor_close": case_symbol_floor_close,
}
LLR_WIDE_CASES = ["llr_scale_wide_%d" % shard for shard in range(LLR_WIDE_SHARDS)]
for shard, name in enumerate(LLR_WIDE_CASES):
    SIGNAL_CASES[name] = lambda shard=shard, name=name: case_llr_scale(name, 7001 + shard)

# The long shards are spread over the first part of the list, so that a run at several jobs does
# not end on them.
FLOOR_WIDE_FIRST = FLOOR_CLASSES[0][2]
FLOOR_WIDE_SHARDS = sum(shards for _, _, shards in FLOOR_CLASSES)
FLOOR_LONG_SHARDS = FLOOR_WIDE_SHARDS - FLOOR_WIDE_FIRST
for shard in sorted(range(FLOOR_WIDE_SHARDS), key=lambda k: k / FLOOR_WIDE_FIRST if k < FLOOR_WIDE_FIRST
                    else 0.8 * (k - FLOOR_WIDE_FIRST) / FLOOR_LONG_SHARDS):
    SIGNAL_CASES["symbol_floor_wide_%d" % shard] = lambda shard=shard: case_symbol_floor_wide(shard)
for shard in range(len(read_floor_search())):
    SIGNAL_CASES["symbol_floor_search_%d" % shard] = lambda shard=shard: case_symbol_floor_search(shard)
for shard in range(FLOOR_SHORT_SHARDS):
    SIGNAL_CASES["symbol_floor_short_%d" % shard] = lambda shard=shard: case_symbol_floor_short(shard)

generate.CASES.update(SIGNAL_CASES)
generate.GENERATED.extend(name for name in SIGNAL_CASES if name not in generate.GENERATED)
