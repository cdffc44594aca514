import math
import os
import sys

import constellation

# The generator runs as a script or is imported by the model checks; its tables are in whichever
# of the two is loading this module.
generate = sys.modules.get("generate") or sys.modules["__main__"]
bounds = generate.bounds
control = generate.control
waveform = generate.waveform
entry = generate.entry
REG_GUARD = generate.REG_GUARD

MODULATIONS = {"qpsk": 0, "8psk": 1, "16qam": 2}
RATE = 3  # the measurement cases run at 16 Msym/s
THROUGHPUT_ESN0 = 20.0  # dB
ACCURACY_ESN0 = 10.0  # dB
ACCURACY_ROUNDS = {128: 10, 240: 10, 512: 10, 4096: 4}  # rounds of 32 bursts
THROUGHPUT_ROUNDS = 6  # rounds of 32 bursts at 128 symbols

# 16QAM at Es/N0 20 dB is expected to get about one symbol in 1e5 wrong from noise alone, which
# the longer cases reach, so the testbench does not fail on a wrong sign there. The judge prints
# the wrong signs against the sent bits of every throughput case.
HARD_CHECK = {"qpsk": True, "8psk": True, "16qam": False}


# FILES FOR THE JUDGE
# The reported arrival is acquisition's estimate over the preamble alone, so its bound is the
# preamble's. The reported frequency adds the carrier loop's integrator at the end of the burst,
# so its bound is that of the whole observation: the preamble known and the data unknown and
# equiprobable in the burst's modulation.
BOUND_NAME = "of the actual observation: arrival over the preamble, frequency over the preamble and unknown data"
data_factors = {}  # information share of an unknown symbol, by modulation and Es/N0


def accuracy_bounds(burst, noise_rms):
    """Arrival in 1/256 symbol and frequency in record units, and the name of the bound."""
    ratio = 10 ** (waveform.esn0_db(burst, noise_rms) / 10)
    key = (burst.modulation, round(ratio, 9))
    if key not in data_factors:
        data_factors[key] = bounds.data_factors(constellation.POINTS[burst.modulation], ratio)[0]
    arrival = 256 * math.sqrt(bounds.crb_timing(ratio, control.PREAMBLE_LEN))
    freq = bounds.frequency_units(math.sqrt(bounds.crb_frequency_burst(ratio, burst.length, data_factors[key])),
                                  burst.rate)
    return arrival, freq, BOUND_NAME


def expect_model_esn0(out_dir):
    """The Es/N0 field of every detected record expected at the model's reading of the same samples."""
    readings = {}
    with open(os.path.join(out_dir, "model.txt")) as f:
        for line in f:
            fields = line.split()
            if len(fields) == 7:
                readings[(int(fields[0]), int(fields[1]))] = int(round(float(fields[6])))
    path = os.path.join(out_dir, "records.txt")
    with open(path) as f:
        lines = [line.split() for line in f]
    with open(path, "w") as f:
        for fields in lines:
            key = (int(fields[1]), int(fields[2]))
            if int(fields[3]) == control.DETECTED and key in readings:
                fields[8] = str(readings[key])
            f.write(" ".join(fields) + "\n")


def measured(case, bounds_file=False, model_esn0=False):
    """The case with the modulation of every entry, and the accuracy bound where asked, beside its files."""
    finish = case.finish

    def finish_measured(out_dir):
        result = finish(out_dir)
        model = result[0]
        if model_esn0:
            expect_model_esn0(out_dir)
        with open(os.path.join(out_dir, "modulations.txt"), "w") as f:
            for r in sorted(model.records, key=lambda r: (r.frame, r.index)):
                f.write("%d %d %d\n" % (r.frame, r.index, r.entry.modulation))
        if bounds_file:
            lines, names = [], set()
            for (frame, index), burst in sorted(case.bursts.items()):
                arrival, freq, name = accuracy_bounds(burst, case.noise_rms)
                lines.append("%d %d %.3f %.1f\n" % (frame, index, arrival, freq))
                names.add(name)
            assert len(names) == 1, "%s: bursts under different bounds" % case.name
            with open(os.path.join(out_dir, "bounds.txt"), "w") as f:
                f.write("# bound %s\n" % names.pop())
                f.writelines(lines)
        return result

    case.finish = finish_measured
    return case


# THROUGHPUT AND ACCURACY
def case_load(name, modulation, length, esn0, rounds, seed):
    """Rounds of back-to-back 16 Msym/s bursts on all 32 bins in one modulation.

    Timing is drawn within half a symbol and frequency errors within 10% of the symbol rate.
    """
    case = generate.Case(name, seed=seed, guard=64, noise_rms=55.0)
    case.write(REG_GUARD, case.guard)
    assert length >= generate.capacity_length(case.guard), "%s: shorter than the capacity rule allows" % name
    duration = control.burst_ticks_ceil(length, RATE)
    code = MODULATIONS[modulation]
    entries = [entry(case.guard + 64 * bin + r * duration, RATE, length, bin, modulation=code)
               for r in range(rounds) for bin in range(32)]
    case.load_plan(entries)
    case.strobe()
    for index, e in enumerate(entries):
        case.burst(1, index, e, esn0=esn0, timing=case.rng.uniform(-0.5, 0.5), freq=case.rng.uniform(-0.1, 0.1))
    case.packet_order = "free"
    return case


def case_throughput(modulation, seed):
    """Six rounds of back-to-back 128-symbol bursts on all 32 bins at Es/N0 20 dB, MER measured.

    A burst drawn late and the next one on its carrier drawn early overlap by up to a symbol, which
    the plan allows. The next burst's first pulse can then decide the last data symbol wrongly and
    lower the burst's Es/N0 reading, in the model as in the block, so the judge holds the block's
    hard decisions to the model's on the same samples and the records to the model's reading.
    """
    case = case_load("throughput_%s_128" % modulation, modulation, 128, THROUGHPUT_ESN0, THROUGHPUT_ROUNDS, seed)
    case.symbol_files = True
    case.model_decisions = True
    case.llr_check = "none"
    return measured(case, model_esn0=True)


def case_throughput_long(modulation, seed, length=4096):
    """Two back-to-back 4,096-symbol bursts on each of the 32 bins at Es/N0 20 dB, sink always ready."""
    case = generate.Case("throughput_%s_%d" % (modulation, length), seed=seed, guard=128, noise_rms=30.0)
    case.write(REG_GUARD, case.guard)
    span = control.burst_ticks_ceil(length, RATE)
    code = MODULATIONS[modulation]

    # bins start 600 ticks apart so that burst ends, and so packets, keep one order
    case.packet_drain = True
    first = [entry(2000 + 600 * k, RATE, length, k, modulation=code) for k in range(32)]
    second = [entry(e.tick + span, RATE, length, e.bin, modulation=code) for e in first]
    entries = first + second
    case.load_plan(entries)
    case.strobe()
    for k, e in enumerate(entries):
        case.burst(1, k, e, esn0=THROUGHPUT_ESN0, timing=0.05 * ((k % 5) - 2), freq=0.01 * ((k % 3) - 1))
    case.symbol_files = True
    if not HARD_CHECK[modulation]:
        case.llr_check = "none"
    return measured(case)


def case_accuracy(modulation, length, seed):
    """Bursts of one length at Es/N0 10 dB with the full offsets, arrival and frequency against the model."""
    name = "accuracy_%s_%d" % (modulation, length)
    case = case_load(name, modulation, length, ACCURACY_ESN0, ACCURACY_ROUNDS[length], seed)
    case.llr_check = "none"

    # The last round's 4,096-symbol bursts end together, and their packets of up to 1,008 beats
    # take longer to read than the records' schedule leaves, so the closing reads wait for them.
    case.packet_drain = length == control.LEN_MAX

    # At Es/N0 10 dB the decisions of 8PSK and 16QAM follow the noise often enough to lift the
    # reading well above the channel's Es/N0, so the records are held to the model's reading.
    return measured(case, bounds_file=True, model_esn0=modulation != "qpsk")


# DETECTION
def case_detection(modulation, rate, shard, empty=False):
    """The QPSK detection plan with 128-symbol bursts of another modulation at Eb/N0 2 dB of their own."""
    name = "detection_%s_%sr%d_%d" % (modulation, "empty_" if empty else "", rate, shard)
    code = MODULATIONS[modulation]
    case = generate.detection_case(name, rate, shard, empty, seed=5000 + 1000 * code + 100 * rate + 50 * empty + shard,
                                   draw_seed=6000 + 100 * code + rate, modulation=code)
    return measured(case)


# TABLES
MEASURE_CASES = {}
for code, modulation in enumerate(("8psk", "16qam"), 1):
    MEASURE_CASES["throughput_%s_128" % modulation] = lambda m=modulation, c=code: case_throughput(m, 7000 + 10 * c)
    MEASURE_CASES["throughput_%s_4096" % modulation] = \
        lambda m=modulation, c=code: case_throughput_long(m, 7001 + 10 * c)
for code, modulation in enumerate(MODULATIONS):
    for k, length in enumerate(ACCURACY_ROUNDS):
        if (modulation, length) != ("qpsk", 240):
            MEASURE_CASES["accuracy_%s_%d" % (modulation, length)] = \
                lambda m=modulation, n=length, seed=7100 + 100 * code + k: case_accuracy(m, n, seed)
for modulation in ("8psk", "16qam"):
    for rate in range(4):
        for shard in range(len(generate.detection_layout(rate)[1])):
            for empty in (False, True):
                name = "detection_%s_%sr%d_%d" % (modulation, "empty_" if empty else "", rate, shard)
                MEASURE_CASES[name] = \
                    lambda m=modulation, r=rate, s=shard, e=empty: case_detection(m, r, s, e)

# The QPSK cases of the same targets get the modulation file, accuracy the bound above, and
# throughput_long the symbol files of the MER check.
for name in ["throughput"] + generate.DETECTION_CASES:
    MEASURE_CASES[name] = lambda original=generate.CASES[name]: measured(original())
MEASURE_CASES["accuracy"] = lambda: measured(generate.case_accuracy(), bounds_file=True)


def case_throughput_long_qpsk():
    case = generate.case_throughput_long()
    case.symbol_files = True
    return measured(case)


MEASURE_CASES["throughput_long"] = case_throughput_long_qpsk

generate.CASES.update(MEASURE_CASES)
generate.GENERATED.extend(name for name in MEASURE_CASES if name not in generate.GENERATED)
