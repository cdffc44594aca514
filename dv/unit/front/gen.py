#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

SAMPLE_RATE = 2.0e9 / 3.0
FULL_SCALE = 2048.0
INPUT_FRAC = 256  # amplifier input written in 1/256 ADC step
TONE_HZ = SAMPLE_RATE / 8  # far above the DC loop, and a period of four cycles
GAIN_REF = 512

SCHEDULE = {
    "cycles": 15000,
    "dc_settled": 2600,  # DC removal converged from reset
    "manual_step": 3600,  # gain_manual 512 to 608
    "power_check": 4200,  # window power with manual gain
    "agc_on": 4600,
    "step_up": 5600,  # 30 dB up
    "step_down": 7600,  # 30 dB down
    "active_on": 8600,
    "burst_up": 8900,  # 25 dB up inside the aperture
    "active_off": 9200,
    "burst_down": 9300,
    "decay_check": 11900,
    "level_up": 11950,  # 15 dB up, so the word held through the reset is off unity
    "hold_on": 12299,  # hold bit, a cycle ahead of the datapath reset alone
    "reset_on": 12300,
    "limit_write": 12299,  # gain_max below the held word, written as the hold bit rises
    "reset_off": 12310,
    "system_reset_on": 13600,  # system and datapath reset together
    "system_reset_off": 13610,
    "catch_cycles": 64,  # clipping must end this soon after the 30 dB step
    "settle_cycles": 256,  # and attacks must be over this soon
    "dc_re": 40,
    "dc_im": -25,
    "gain_ref": GAIN_REF,
}

LEVELS = [  # (first cycle, amplifier input in dB below full scale)
    (0, 12.0),
    (SCHEDULE["agc_on"], 20.0),
    (SCHEDULE["step_up"], -10.0),
    (SCHEDULE["step_down"], 20.0),
    (SCHEDULE["burst_up"], -5.0),
    (SCHEDULE["burst_down"], 20.0),
    (SCHEDULE["level_up"], 5.0),
]


def main():
    outdir = pathlib.Path(sys.argv[1])
    cycles = SCHEDULE["cycles"]
    ticks = 2 * cycles
    n = np.arange(ticks)
    level = np.zeros(ticks)
    for first, below in LEVELS:
        level[2 * first :] = FULL_SCALE * 10.0 ** (-below / 20.0)
    x = level * np.exp(2j * np.pi * TONE_HZ / SAMPLE_RATE * n + 0.3j)

    def field(value):
        return int(value) & 0xFFFFFF

    with open(outdir / "input.hex", "w") as f:
        for c in range(cycles):
            words = []
            for t in (2 * c + 1, 2 * c):
                words.append(field(round(x[t].imag * INPUT_FRAC)))
                words.append(field(round(x[t].real * INPUT_FRAC)))
            f.write("".join(f"{w:06x}" for w in words) + "\n")

    # Window power with the manual gain of 608 (+6 dB) that is in force at the power check:
    # the ADC codes the amplifier model will give, DC removed, in 1/16 dB below full scale.
    gain = 10.0 ** ((608 - 512) / 320.0)
    first = 2 * (SCHEDULE["manual_step"] + 200)
    last = 2 * SCHEDULE["power_check"]
    codes = np.round(x[first:last] * gain)
    power = np.mean(np.abs(codes) ** 2)
    expected = 160.0 * np.log10(FULL_SCALE**2 / power)

    with open(outdir / "schedule.txt", "w") as f:
        for key, value in SCHEDULE.items():
            f.write(f"{key} {value}\n")
        f.write(f"power_expected {int(round(expected * 16))}\n")  # 1/256 dB
        f.write("end 0\n")
    print(f"expected window power {expected:.2f} (1/16 dB)")


if __name__ == "__main__":
    main()
