#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

import select_model as model

NUM_BINS = 32
BIN_MAX = (1 << 17) - 1
TOLERANCE16 = 32  # two output LSBs, in 1/16 LSB
MER_LIMIT_DB = 30.0
HISTORY_MER_LIMIT_DB = 40.0  # first symbols after a burst on the same carrier, full history
LATENCY_TICKS = 5200
WIDE_FIRST_CHECKED = 16  # outputs from here on have their whole window at wideband index 0 or later
ARM_LEAD = (2688, 1216, 512, 176)  # the specification's lookahead A(r) in ticks by rate code
ARM_LATEST = 135  # ticks past open - A(r) that an arm of a plan within capacity may come
DUE_TICKS = 8192  # close to due tick, the earliest a record can leave and free its context


class Scenario:
    def __init__(self, seed, frames):
        self.rng = np.random.default_rng(seed)
        self.frames = frames
        self.bins = np.zeros((frames, NUM_BINS), dtype=complex)
        self.commands = []
        self.segments = []  # (ctx, arm dict, aborted)
        self.bursts = {}
        self.mer_limit = MER_LIMIT_DB

    # SIGNALS
    def add_noise(self, sigma):
        shape = self.bins.shape
        self.bins += sigma * (self.rng.standard_normal(shape) + 1j * self.rng.standard_normal(shape))

    def add_tone(self, bin_index, cycles_per_sample, amplitude):
        f = np.arange(self.frames)
        phase0 = self.rng.uniform(0, 2 * np.pi)
        self.bins[:, bin_index] += amplitude * np.exp(1j * (2 * np.pi * cycles_per_sample * f + phase0))

    def add_burst(self, bin_index, offset, rate, centre_tick, symbols, amplitude):
        """QPSK burst whose symbol 0 is centred at centre_tick, shaped at the bin rate."""
        d = model.decimation(rate)
        symbol_ticks = 125.0 * d / 3.0
        f = np.arange(self.frames)
        tau = 16.0 * f - 240.5
        carrier = np.exp(2j * np.pi * (offset / 2.0**32) * f)
        x = np.zeros(self.frames, dtype=complex)
        for k, a in enumerate(symbols):
            t = (tau - centre_tick - k * symbol_ticks) / symbol_ticks
            near = np.abs(t) < 8
            x[near] += a * model.rrc_pulse(t[near])
        self.bins[:, bin_index] += amplitude * x * carrier

    # COMMANDS
    def arm(self, ctx, open_tick, close_tick, rate, bin_index, offset, lead):
        tick = (open_tick - lead) & ~1
        assert open_tick - tick >= 28
        command = ["A", tick, ctx, open_tick, close_tick, rate, bin_index, offset, 0]
        self.commands.append(command)
        arm = dict(ctx=ctx, open=open_tick, close=close_tick, rate=rate, bin=bin_index, offset=offset,
                   command=command)
        self.segments.append([ctx, arm, False])
        return arm

    def release(self, ctx, tick):
        self.commands.append(["R", tick & ~1, ctx, 0, 0, 0, 0, 0, 0])

    def reset(self, tick, cycles):
        self.commands.append(["X", tick & ~1, cycles, 0, 0, 0, 0, 0, 0])
        for segment in self.segments:
            if segment[1]["open"] - 2000 < tick:
                segment[2] = True

    def spread_arm_ticks(self):
        """Arms go out one per cycle, so collisions move the later one a cycle earlier."""
        arms = sorted((c for c in self.commands if c[0] == "A"), key=lambda c: c[1])
        used = set()
        for c in arms:
            while c[1] in used:
                c[1] -= 2
            assert c[3] - c[1] >= 28
            used.add(c[1])

    # OUTPUT FILES
    def write(self, outdir, end_tick):
        outdir = Path(outdir)
        outdir.mkdir(parents=True, exist_ok=True)
        self.spread_arm_ticks()
        q = np.round(self.bins)
        assert np.abs(q.real).max() <= BIN_MAX and np.abs(q.imag).max() <= BIN_MAX
        re = q.real.astype(np.int64) & ((1 << 18) - 1)
        im = q.imag.astype(np.int64) & ((1 << 18) - 1)
        words = (im << 18) | re
        with open(outdir / "bins.mem", "w") as fh:
            for w in words.reshape(-1):
                fh.write(f"{int(w):09x}\n")
        (outdir / "bins.cfg").write_text(f"{self.frames} {TOLERANCE16} {end_tick} {self.mer_limit}\n")
        self.commands.sort(key=lambda c: c[1])
        with open(outdir / "cmds.txt", "w") as fh:
            for c in self.commands:
                fh.write(" ".join(str(v) for v in c) + "\n")

        stats = []
        by_ctx = {}
        for number, (ctx, arm, aborted) in enumerate(self.segments):
            by_ctx.setdefault(ctx, []).append((number, arm, aborted))
        with open(outdir / "expect.txt", "w") as fh, open(outdir / "wide.txt", "w") as wide_fh:
            for ctx in sorted(by_ctx):
                for number, arm, aborted in sorted(by_ctx[ctx], key=lambda s: s[1]["open"]):
                    out, _, wide, phase768 = model.context_output(
                        q, arm["open"], arm["close"], arm["rate"], arm["bin"], arm["offset"],
                        arm["command"][1], arm.get("extra_history", 0)
                    )
                    self.check_wide(arm, out, wide, phase768)
                    wide_fh.write(f"W {ctx} {len(wide)} {int(aborted)}\n")
                    for m, value in enumerate(wide):
                        tick6 = model.wide_tick6(arm["open"], arm["rate"], m)
                        wide_fh.write(
                            f"{m} {int(np.round(value.real * 16))} {int(np.round(value.imag * 16))} "
                            f"{int(m == len(wide) - 1)} {tick6}\n"
                        )
                    peak = np.abs(np.concatenate([out.real, out.imag])).max()
                    assert peak < 30000, f"context {ctx} would saturate"
                    exponents = model.exponent_bounds(out)
                    ideal = self.ideal_symbols(number, out, self.mer_limit)
                    fh.write(f"S {ctx} {len(out)} {int(aborted)} {number}\n")
                    for n, value in enumerate(out):
                        tick6 = model.sample_tick6(arm["open"], arm["rate"], n)
                        ontime, ideal_value = ideal.get(n, (0, 0j))
                        fh.write(
                            f"{n} {int(np.round(value.real * 16))} {int(np.round(value.imag * 16))} "
                            f"{int(n == len(out) - 1)} {tick6} {exponents[n][0]} {exponents[n][1]} {ontime} "
                            f"{int(np.round(ideal_value.real * 16))} {int(np.round(ideal_value.imag * 16))}\n"
                        )
                    stats.append((ctx, number, len(out)))
        return stats

    @staticmethod
    def check_wide(arm, out, wide, phase768):
        """The model's own check of the wideband convention: output n is the RRC of the wideband
        samples at position n x 125 / 96 plus a phase set by the open tick and the rate alone."""
        assert phase768 == model.wide_phase768(arm["open"], arm["rate"]), "wideband phase rule"
        for n in range(WIDE_FIRST_CHECKED, len(out)):
            assert abs(model.rrc_from_wide(wide, phase768, n) - out[n]) < 1e-6, "wideband position rule"

    def ideal_symbols(self, number, out, limit):
        """On-time samples of a burst, with the gain and phase fitted on the model's own output."""
        if number not in self.bursts:
            return {}
        start, symbols = self.bursts[number]
        index = start + 2 * np.arange(len(symbols))
        got = out[index]
        gain = np.vdot(symbols, got) / np.vdot(symbols, symbols)
        ideal = gain * symbols
        error = np.sum(np.abs(got - ideal) ** 2)
        mer = 10 * np.log10(np.sum(np.abs(ideal) ** 2) / error)
        late = out[index + 1]
        mer_late = 10 * np.log10(np.sum(np.abs(ideal) ** 2) / np.sum(np.abs(late - ideal) ** 2))
        print(f"segment {number}: model MER {mer:.1f} dB on time, {mer_late:.1f} dB half a symbol late")
        assert mer > limit + 3, "model misses the on-time sample"
        assert mer_late < limit - 10, "on-time check would not see a slip"
        return {int(i): (1, v) for i, v in zip(index, ideal)}


def qpsk(rng, count):
    bits = rng.integers(0, 2, size=(count, 2))
    return ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)


def symbol_rate_per_sample(rate):
    return 0.384 / model.decimation(rate)


def span_ticks(rate, samples):
    return int(np.ceil(samples * 125 * model.decimation(rate) / 6))


def scenario_chain(outdir):
    """All 64 contexts at mixed rates, then release and re-arm of a third of them."""
    sc = Scenario(seed=11, frames=3600)
    rng = sc.rng
    sc.add_noise(30.0)
    tones = []
    for b in range(24):
        for _ in range(3):
            rate = int(rng.integers(0, 4))
            nu = rng.uniform(-0.25, 0.25) if rate < 3 else rng.uniform(-0.05, 0.05)
            delta = rng.uniform(-0.15, 0.15) * symbol_rate_per_sample(rate)
            sc.add_tone(b, nu + delta, rng.uniform(1500, 6000))
            tones.append((b, nu, rate))
    opens = {}
    for ctx in range(56):
        b, nu, rate = tones[(ctx * 5) % len(tones)]
        rate = ctx % 4
        open_tick = 1500 + 40 * ctx + int(rng.integers(0, 32))
        close_tick = open_tick + max(3200, span_ticks(rate, 40)) + int(rng.integers(0, 400))
        offset = int(round(nu * 2**32))
        sc.arm(ctx, open_tick, close_tick, rate, b, offset, int(rng.integers(64, 1024)))
        opens[ctx] = close_tick
    for i, ctx in enumerate(range(56, 64)):
        rate = i % 4
        b = 24 + i
        nu = rng.uniform(-0.2, 0.2) if rate < 3 else rng.uniform(-0.03, 0.03)
        offset = int(round(nu * 2**32))
        open_tick = 1700 + 300 * i + int(rng.integers(0, 16))
        start = 24
        symbols = qpsk(rng, 24)
        centre = open_tick + start * 125 * model.decimation(rate) / 6
        sc.add_burst(b, offset, rate, centre, symbols, 5000.0)
        close_tick = open_tick + max(3200, span_ticks(rate, start + 2 * len(symbols) + 16))
        arm = sc.arm(ctx, open_tick, close_tick, rate, b, offset, int(rng.integers(64, 1024)))
        sc.bursts[len(sc.segments) - 1] = (start, symbols)
        opens[ctx] = close_tick
    # re-arm a third of the contexts with new rates after their release
    end_tick = 0
    for ctx in range(0, 64, 3):
        release_tick = opens[ctx] + DUE_TICKS
        sc.release(ctx, release_tick)
        b, nu, _ = tones[(ctx * 7 + 1) % len(tones)]
        rate = (ctx // 3) % 4
        open_tick = release_tick + 200 + int(rng.integers(0, 64))
        close_tick = open_tick + span_ticks(rate, 30) + int(rng.integers(0, 200))
        if ctx % 2 == 0:
            # close on a sample tick, so the flush counts from that sample
            close_tick = open_tick + 125 * model.decimation(rate) * 36 // 6
        lead = 62 if ctx % 9 == 0 else int(rng.integers(64, 120))
        if ctx == 63:
            # a 2 Msym/s burst whose symbol 0 sits on the open tick
            b, nu, rate = 31, 0.11, 0
            symbols = qpsk(np.random.default_rng(99), 24)
            sc.add_burst(b, int(round(nu * 2**32)), rate, open_tick, symbols, 5000.0)
            close_tick = open_tick + span_ticks(rate, 2 * len(symbols) + 16)
            sc.bursts[len(sc.segments)] = (0, symbols)
        if ctx == 57:
            # a 4 Msym/s burst at the late edge of a 500-tick guard, its tail past the close only in the flush
            b, nu, rate, guard = 30, 0.07, 1, 500
            symbols = qpsk(np.random.default_rng(57), 24)
            d = model.decimation(rate)
            sc.add_burst(b, int(round(nu * 2**32)), rate, open_tick + 2 * guard, symbols, 5000.0)
            close_tick = open_tick + 2 * guard - (-len(symbols) * 125 * d // 3)
            sc.bursts[len(sc.segments)] = (2 * guard * 6 // (125 * d), symbols)
        sc.arm(ctx, open_tick, close_tick, rate, b, int(round(nu * 2**32)), lead)
        end_tick = max(end_tick, model.feed_end_tick(open_tick, close_tick, rate) + LATENCY_TICKS + 200)
    assert end_tick < 16 * sc.frames - 4000
    stats = sc.write(outdir, end_tick)
    print(f"{len(stats)} context segments, {sum(s[2] for s in stats)} samples, end tick {end_tick}")


def scenario_reset(outdir):
    """Datapath reset with every armed context running, then a fresh set of arms."""
    sc = Scenario(seed=23, frames=2200)
    rng = sc.rng
    sc.add_noise(30.0)
    tones = []
    for b in range(32):
        rate = int(rng.integers(0, 4))
        nu = rng.uniform(-0.2, 0.2) if rate < 3 else rng.uniform(-0.04, 0.04)
        sc.add_tone(b, nu, rng.uniform(2000, 6000))
        tones.append((b, nu, rate))
    before = [0, 63, 7, 8, 15, 16, 31, 32, 40, 47, 48, 55, 56, 57, 3, 12]
    for i, ctx in enumerate(before):
        b, nu, rate = tones[i]
        open_tick = 1200 + 60 * i
        close_tick = open_tick + 12000
        sc.arm(ctx, open_tick, close_tick, rate, b, int(round(nu * 2**32)), 500)
    reset_tick = 9000
    reset_cycles = 20
    sc.reset(reset_tick, reset_cycles)
    end_tick = 0
    for i, ctx in enumerate(before[:8]):
        sc.release(ctx, reset_tick + 60 + 2 * i)
    after = before[:8] + [1, 9, 17, 25, 33, 41, 49, 62]
    for i, ctx in enumerate(after):
        b, nu, _ = tones[(i + 5) % 32]
        rate = i % 4
        open_tick = reset_tick + 400 + 50 * i
        if ctx == 1:
            # armed in the first cycle after the reset ends
            open_tick = reset_tick + 2 * reset_cycles + 300
        close_tick = open_tick + max(2000, span_ticks(rate, 32))
        sc.arm(ctx, open_tick, close_tick, rate, b, int(round(nu * 2**32)), 300)
        end_tick = max(end_tick, model.feed_end_tick(open_tick, close_tick, rate) + LATENCY_TICKS + 200)
    assert end_tick < 16 * sc.frames - 4000
    stats = sc.write(outdir, end_tick)
    print(f"{len(stats)} context segments, {sum(s[2] for s in stats)} samples, end tick {end_tick}")


def scenario_full(outdir):
    """Every context at 16 Msym/s, two per bin on one burst each, all running together."""
    sc = Scenario(seed=37, frames=900)
    rng = sc.rng
    sc.add_noise(20.0)
    rate = 3
    end_tick = 0
    for b in range(NUM_BINS):
        nu = rng.uniform(-0.03, 0.03)
        offset = int(round(nu * 2**32))
        symbols = qpsk(rng, 40)
        first_open = 1500 + 24 * b + int(rng.integers(0, 8))
        centre = first_open + 24 * 125 / 6
        sc.add_burst(b, offset, rate, centre, symbols, 4000.0)
        # the second context opens 250 ticks earlier, so symbol 0 is its sample 36
        for ctx, open_tick, start in ((b, first_open, 24), (b + 32, first_open - 250, 36)):
            close_tick = open_tick + span_ticks(rate, start + 2 * len(symbols) + 16)
            lead = 62 if b % 4 == 0 else int(rng.integers(64, 1024))
            sc.arm(ctx, open_tick, close_tick, rate, b, offset, lead)
            sc.bursts[len(sc.segments) - 1] = (start, symbols)
            end_tick = max(end_tick, model.feed_end_tick(open_tick, close_tick, rate) + LATENCY_TICKS + 200)
    assert end_tick < 16 * sc.frames - 4000
    stats = sc.write(outdir, end_tick)
    print(f"{len(stats)} context segments, {sum(s[2] for s in stats)} samples, end tick {end_tick}")


def scenario_history(outdir):
    """A short burst right after another on its carrier at 2 and 4 Msym/s, with the aperture
    opening one symbol before it, so its first symbols need filter history from before the open."""
    sc = Scenario(seed=41, frames=2400)
    sc.mer_limit = HISTORY_MER_LIMIT_DB
    rng = sc.rng
    sc.add_noise(1.0)
    end_tick = 0
    for ctx, (rate, b) in enumerate(((0, 5), (1, 18))):
        d = model.decimation(rate)
        symbol_ticks = 125.0 * d / 3.0
        offset = int(round(rng.uniform(-0.05, 0.05) / d * 2**32))
        open_tick = 16000 + 700 * ctx
        centre = open_tick + symbol_ticks
        sc.add_burst(b, offset, rate, centre - 40 * symbol_ticks, qpsk(rng, 40), 5000.0)
        symbols = qpsk(rng, 6)
        sc.add_burst(b, offset, rate, centre, symbols, 5000.0)
        close_tick = open_tick + span_ticks(rate, 2 + 2 * len(symbols) + 16)
        sc.arm(ctx, open_tick, close_tick, rate, b, offset, 1024)
        sc.bursts[len(sc.segments) - 1] = (2, symbols)
        end_tick = max(end_tick, model.feed_end_tick(open_tick, close_tick, rate) + LATENCY_TICKS + 200)
    assert end_tick < 16 * sc.frames - 4000
    stats = sc.write(outdir, end_tick)
    print(f"{len(stats)} context segments, {sum(s[2] for s in stats)} samples, end tick {end_tick}")


def scenario_lookahead(outdir):
    """Contexts armed A(r) before their open, A(r) - 135 ticks before it (the latest arm of a plan
    within capacity, the last of 64 entries on one arm tick), and at the least lead with which
    select keeps the full history, checked against a model with a much longer history, so
    output 0 must already have its whole filter history."""
    sc = Scenario(seed=53, frames=1500)
    rng = sc.rng
    sc.add_noise(5000.0)
    end_tick = 0
    bins = ((3, 27, 30), (9, 5, 6), (14, 11, 12), (20, 17, 18))
    cases = []
    for rate in range(4):
        least = 16 * (model.HISTORY_FRAMES[rate] - 2) + 15
        cases += [(rate, bins[rate][0], ARM_LEAD[rate]), (rate, bins[rate][1], ARM_LEAD[rate] - ARM_LATEST),
                  (rate, bins[rate][2], least)]
    for ctx, (rate, b, lead) in enumerate(cases):
        d = model.decimation(rate)
        offset = int(round(rng.uniform(-0.05, 0.05) / d * 2**32))
        open_tick = 6000 + 37 * ctx + int(rng.integers(0, 16))
        close_tick = open_tick + span_ticks(rate, 40)
        arm = sc.arm(ctx, open_tick, close_tick, rate, b, offset, lead)
        arm_tick = arm["command"][1]
        # reference: 64 frames more history, a multiple of every D so the grid is unchanged
        arm["extra_history"] = 64
        reference = model.context_output(sc.bins, open_tick, close_tick, rate, b, offset, arm_tick, 64)[0]
        own = model.context_output(sc.bins, open_tick, close_tick, rate, b, offset, arm_tick)[0]
        full = np.abs(own - reference).max()
        assert model.start_lead(open_tick, arm_tick, rate) == model.HISTORY_FRAMES[rate]
        assert full < 1 / 16, "the start rule leaves the outputs short of history"
        message = f"rate {rate} armed {lead} ticks ahead: outputs off the reference by {full:.1e} LSB"
        # A quarter of the history must be visible in the first outputs, or the check would be
        # blind. At 16 Msym/s output 0 needs nothing before the frame of its open tick.
        if rate < 3:
            cut = model.HISTORY_FRAMES[rate] * 3 // 4 // d * d
            short = model.context_output(sc.bins, open_tick, close_tick, rate, b, offset, arm_tick, -cut)[0]
            seen = np.abs(short[:4] - reference[:4]).max()
            message += f", {seen:.1f} LSB with a quarter of the history"
            assert seen * 16 > 2 * TOLERANCE16, "the check would not see a short history"
        print(message)
        end_tick = max(end_tick, model.feed_end_tick(open_tick, close_tick, rate) + LATENCY_TICKS + 200)
    assert end_tick < 16 * sc.frames - 4000
    stats = sc.write(outdir, end_tick)
    print(f"{len(stats)} context segments, {sum(s[2] for s in stats)} samples, end tick {end_tick}")


if __name__ == "__main__":
    SCENARIOS = {
        "chain": scenario_chain,
        "reset": scenario_reset,
        "full": scenario_full,
        "history": scenario_history,
        "lookahead": scenario_lookahead,
    }
    SCENARIOS[sys.argv[1]](sys.argv[2])
