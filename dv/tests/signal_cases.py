import sys

# Loaded by generate.py after measure_cases.
generate = sys.modules.get("generate") or sys.modules["__main__"]
waveform = generate.waveform
entry = generate.entry
offset_word = generate.offset_word
REG_GUARD = generate.REG_GUARD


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


# TABLES
SIGNAL_CASES = {
    "hold_guard_wide": case_hold_guard_wide,
}

generate.CASES.update(SIGNAL_CASES)
generate.GENERATED.extend(name for name in SIGNAL_CASES if name not in generate.GENERATED)
