#!/usr/bin/env python3
"""Detection counts and measurement errors over top-level runs.

Usage: summarize.py [targets] RUN_FOLDER CASE_FOLDER [RUN_FOLDER CASE_FOLDER ...]
A run folder holds the testbench's records_out.txt and a case folder its
records.txt, and model.txt and bounds.txt where the case has them. Records
are paired by frame and plan index. Where the model also detected a burst,
the block's and the model's errors against the synthesized values are
compared on the same bursts. MER is measured on the loops' output symbols
that the testbench takes inside the top (symbols_out.txt and
symbol_records.txt in the run folder), against the transmitted symbols
(symbols.txt) and the model's symbol errors (model_mer.txt) of the case.
The MER floor takes every burst of symbols.txt on its own, against the
transmitted symbols alone.
Bursts listed in the case's neighbour.txt are judged on their own: Es/N0
against the value with a stronger neighbour's leakage, and hard decisions
(packets_out.txt) against a bound on bit errors.
With --by-rate the MER floor is also given by rate, with the parameters of
each rate's worst and best burst from the case's bursts.txt.
With --llr-scale-within the mean LLR of every bit position of every
modulation, signed by the sent bit, is compared with the mean of the
specification's LLR worked out from the ideal receiver's symbols and the
channel's N0 in the case's llr_ideal.txt.
The Es/N0 reading of each burst in the case's own_symbols.txt is judged
against the Es/N0 of that burst's loop symbols against its transmitted
symbols, with one complex gain over the burst taken out as the reading
does. The model's reading is printed beside it.
With --decisions-as-model every wrong sign of the block's packets, against
the sent bits, must also be wrong in the model's hard decisions on the same
samples (model_bits.txt), and both counts are printed.
With --modulation every planned entry of the runs must be of that
modulation by the case's modulations.txt, so a target is judged on one
modulation alone. The bound file names the bound it holds on its first
line, and the judge prints it.
Each target given fails the run when it is missed or cannot be measured,
and a missing or unreadable file that a target needs is a miss.
"""

import argparse
import math
import os
import sys

DETECTED = 0
MISSED = 1
FIELDS = ("arrival", "freq_error", "power", "esn0")
TIMING_FIELDS = ("arrival", "freq_error")
MODULATIONS = ("qpsk", "8psk", "16qam")

# CONSTELLATIONS
# Points by label value, bit k of the value being label bit bk (interface specification, Modulations).
QPSK_POINTS = [complex(1 - 2 * (label & 1), 1 - 2 * (label >> 1)) / math.sqrt(2) for label in range(4)]
PSK8_ROUND = ("000", "001", "101", "100", "110", "111", "011", "010")  # b0 b1 b2 from k = 0
PSK8_POINTS = [0j] * 8
for k, text in enumerate(PSK8_ROUND):
    PSK8_POINTS[int(text[::-1], 2)] = complex(math.cos(math.pi / 8 + k * math.pi / 4),
                                              math.sin(math.pi / 8 + k * math.pi / 4))
QAM16_POINTS = [complex((1 - 2 * (label & 1)) * (1 + 2 * ((label >> 2) & 1)),
                        (1 - 2 * ((label >> 1) & 1)) * (1 + 2 * (label >> 3))) / math.sqrt(10)
                for label in range(16)]
POINTS = (QPSK_POINTS, PSK8_POINTS, QAM16_POINTS)


def read_records(path):
    records = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) != 10:
                raise ValueError(f"{path} line {number}: {line.strip()}")
            key = (int(fields[1]), int(fields[2]))
            status = int(fields[3])
            values = [None if text == "x" else int(text) for text in fields[5:9]]
            records[key] = (status, values)
    return records


def read_model(path, needed=False):
    """The model's estimates of the bursts it detected; a missed burst has a line of three fields."""
    results = {}
    if not needed and not os.path.exists(path):
        return results
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) == 7 and int(fields[2]) == DETECTED:
                results[(int(fields[0]), int(fields[1]))] = [float(text) for text in fields[3:]]
            elif len(fields) != 3 or int(fields[2]) != MISSED:
                raise ValueError(f"{path} line {number}: unreadable")
    return results


def read_bounds(path, needed=False):
    """Bounds by frame and index, and the name of the bound from the first line where it has one."""
    bounds = {}
    name = "not named"
    if not needed and not os.path.exists(path):
        return bounds, name
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if fields[:2] == ["#", "bound"]:
                name = " ".join(fields[2:])
            elif len(fields) == 4:
                bounds[(int(fields[0]), int(fields[1]))] = [float(text) for text in fields[2:]]
            else:
                raise ValueError(f"{path} line {number}: unreadable")
    return bounds, name


def read_modulations(path):
    """Modulation code of every planned entry by frame and index."""
    codes = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 3 or int(fields[2]) not in range(len(MODULATIONS)):
                raise ValueError(f"{path} line {number}: unreadable")
            codes[(int(fields[0]), int(fields[1]))] = int(fields[2])
    return codes


def read_sent(path):
    """Transmitted data symbols by frame and index, one label digit per symbol."""
    sent = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) not in (4, 5) or len(fields[3]) != int(fields[2]):
                raise ValueError(f"{path} line {number}: unreadable")
            points = POINTS[int(fields[4]) if len(fields) == 5 else 0]
            labels = [int(digit, 16) for digit in fields[3]]
            if max(labels, default=0) >= len(points):
                raise ValueError(f"{path} line {number}: label outside the modulation")
            sent[(int(fields[0]), int(fields[1]))] = [points[label] for label in labels]
    return sent


def read_model_errors(path):
    errors = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 4:
                raise ValueError(f"{path} line {number}: unreadable")
            errors[(int(fields[0]), int(fields[1]))] = (int(fields[2]), float(fields[3]))
    return errors


def read_probe(run):
    """The loops' output symbols of each detected record, and what could not be placed.

    A context carries one burst at a time, so its bursts leave in the order of its detected records.
    """
    unit = None
    bursts = {}  # completed bursts of each context, oldest first
    open_bursts = {}
    problems = []
    with open(f"{run}/symbols_out.txt") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if fields[:2] == ["#", "sym_one"] and len(fields) == 3:
                unit = float(fields[2])
                continue
            if len(fields) != 6 or unit is None:
                raise ValueError(f"{run}/symbols_out.txt line {number}: unreadable")
            ctx, first, last = int(fields[1]), int(fields[2]), int(fields[3])
            value = complex(int(fields[4]), int(fields[5])) / unit
            if first:
                if ctx in open_bursts:
                    problems.append(f"context {ctx}: burst restarted at cycle {fields[0]}")
                open_bursts[ctx] = []
            if ctx not in open_bursts:
                problems.append(f"context {ctx}: symbol outside a burst at cycle {fields[0]}")
                continue
            open_bursts[ctx].append(value)
            if last:
                bursts.setdefault(ctx, []).append(open_bursts.pop(ctx))
    for ctx in open_bursts:
        problems.append(f"context {ctx}: burst without its last symbol")
    symbols = {}
    with open(f"{run}/symbol_records.txt") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 4:
                raise ValueError(f"{run}/symbol_records.txt line {number}: unreadable")
            if int(fields[2]) != DETECTED:
                continue
            key, ctx = (int(fields[0]), int(fields[1])), int(fields[3])
            if bursts.get(ctx):
                symbols[key] = bursts[ctx].pop(0)
            else:
                problems.append(f"frame {key[0]} index {key[1]}: detected on context {ctx} without symbols")
    for ctx, left in bursts.items():
        if left:
            problems.append(f"context {ctx}: {len(left)} bursts of symbols without a detected record")
    return symbols, problems


def check_neighbour(run, case):
    """Es/N0 and bit errors of the bursts in neighbour.txt; returns the failures."""
    failures = []
    received = read_records(f"{run}/records_out.txt")
    packets = {}
    with open(f"{run}/packets_out.txt") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 5 and fields[4] != "-":
                packets[(int(fields[0]), int(fields[1]))] = [int(text) for text in fields[4].split(",")]
    with open(f"{case}/neighbour.txt") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 7:
                raise ValueError(f"{case}/neighbour.txt line {number}: unreadable")
            key = (int(fields[0]), int(fields[1]))
            esn0, tolerance, bound, count = (int(text) for text in fields[2:6])
            name = f"frame {key[0]} index {key[1]}"
            status, values = received.get(key, (None, None))
            if status != DETECTED or values[3] is None:
                failures.append(f"{name}: no detected record")
                continue
            llrs = packets.get(key)
            if llrs is None or len(llrs) != count:
                failures.append(f"{name}: packet missing or not of {count} LLRs")
                continue
            bits = int(fields[6], 16)
            errors = sum((llr < 0) != ((bits >> i) & 1) for i, llr in enumerate(llrs))
            print(f"neighbour {name}: esn0 {values[3]} expected {esn0} within {tolerance},"
                  f" {errors} bit errors, bound {bound}")
            if abs(values[3] - esn0) > tolerance:
                failures.append(f"{name}: esn0 {values[3]}, expected {esn0} within {tolerance}")
            if errors > bound:
                failures.append(f"{name}: {errors} bit errors over the bound of {bound}")
    return failures


def bit_errors(run, case):
    """Wrong LLR signs against the sent bits over the packets of a run, and the LLRs compared."""
    sent = {}
    with open(f"{case}/packets.txt") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 5:
                raise ValueError(f"{case}/packets.txt line {number}: unreadable")
            if fields[4] != "-":
                sent[(int(fields[0]), int(fields[1]))] = (int(fields[2]), int(fields[4], 16))
    errors = compared = 0
    with open(f"{run}/packets_out.txt") as handle:
        for line in handle:
            fields = line.split()
            key = (int(fields[0]), int(fields[1])) if len(fields) == 5 else None
            if key not in sent or fields[4] == "-":
                continue
            count, bits = sent[key]
            llrs = [int(text) for text in fields[4].split(",")]
            if len(llrs) != count:
                raise ValueError(f"{run}/packets_out.txt: frame {key[0]} index {key[1]} has {len(llrs)} LLRs")
            errors += sum((llr < 0) != ((bits >> i) & 1) for i, llr in enumerate(llrs))
            compared += count
    return errors, compared


def read_bits(path, columns):
    """Frame and index to (count, bits) from lines of that many fields, the bits in hex last."""
    result = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != columns:
                raise ValueError(f"{path} line {number}: unreadable")
            if fields[-1] != "-":
                result[(int(fields[0]), int(fields[1]))] = (int(fields[2]), int(fields[-1], 16))
    return result


def decisions_against_model(run, case):
    """Wrong signs of the block's and of the model's on the same samples; returns figures and failures."""
    sent = read_bits(f"{case}/packets.txt", 5)
    model = read_bits(f"{case}/model_bits.txt", 4)
    failures = []
    block_wrong = model_wrong = block_only = model_only = compared = 0
    seen = set()
    with open(f"{run}/packets_out.txt") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 5 or fields[4] == "-":
                continue
            key = (int(fields[0]), int(fields[1]))
            if key not in sent:
                continue
            seen.add(key)
            count, bits = sent[key]
            llrs = [int(text) for text in fields[4].split(",")]
            if key not in model or model[key][0] != count or len(llrs) != count:
                failures.append(f"frame {key[0]} index {key[1]}: {len(llrs)} LLRs, {count} sent, "
                                f"{model[key][0] if key in model else 'no'} model decisions")
                continue
            decided = model[key][1]
            compared += count
            for i, llr in enumerate(llrs):
                truth = (bits >> i) & 1
                block_error = (llr < 0) != truth
                model_error = ((decided >> i) & 1) != truth
                block_wrong += block_error
                model_wrong += model_error
                block_only += block_error and not model_error
                model_only += model_error and not block_error
                if block_error and not model_error and block_only <= 5:
                    print(f"decisions: frame {key[0]} index {key[1]} LLR {i} wrong in the block alone ({llr})")
    for key in sorted(set(sent) - seen):
        failures.append(f"frame {key[0]} index {key[1]}: no packet")
    return (block_wrong, model_wrong, block_only, model_only, compared), failures


def own_symbols_esn0(symbols, sent):
    """Es/N0 in 1/16 dB of the symbols against the sent ones of unit power, after the common gain."""
    gain = sum(g * s.conjugate() for g, s in zip(symbols, sent)) / len(sent)
    noise = sum(abs(g - gain * s) ** 2 for g, s in zip(symbols, sent)) / len(sent)
    return 160 * math.log10(abs(gain) ** 2 / noise) if noise > 0 else float("inf")


def check_own_symbols(run, case):
    """Es/N0 readings of the bursts in own_symbols.txt against their own loop symbols; returns the failures."""
    received = read_records(f"{run}/records_out.txt")
    sent = read_sent(f"{case}/symbols.txt")
    model_errors = read_model_errors(f"{case}/model_mer.txt")
    probed, failures = read_probe(run)
    with open(f"{case}/own_symbols.txt") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 4:
                raise ValueError(f"{case}/own_symbols.txt line {number}: unreadable")
            key = (int(fields[0]), int(fields[1]))
            tolerance = int(fields[2])
            name = f"frame {key[0]} index {key[1]}"
            status, values = received.get(key, (None, None))
            symbols, got = sent.get(key), probed.get(key)
            if status != DETECTED or values[3] is None:
                failures.append(f"{name}: no detected record")
                continue
            if symbols is None or got is None or len(got) != len(symbols):
                failures.append(f"{name}: {0 if got is None else len(got)} symbols from the loops, "
                                f"{0 if symbols is None else len(symbols)} sent")
                continue
            measured = own_symbols_esn0(got, symbols)
            mer = mer_db(len(symbols), sum(abs(g - s) ** 2 for g, s in zip(got, symbols)))
            model = "missed" if fields[3] == "x" else fields[3]
            if key in model_errors:
                model += f" (its symbols' MER {mer_db(*model_errors[key]):.2f} dB)"
            print(f"own symbols {name}: esn0 {values[3]}, on its loop symbols {measured:.1f} within {tolerance}"
                  f" (MER {mer:.2f} dB with no gain taken out), model {model}")
            if not abs(values[3] - measured) <= tolerance:
                failures.append(f"{name}: esn0 {values[3]}, its loop symbols {measured:.1f} within {tolerance}")
    return failures


# LLR SCALE
# The reference is the specification's LLR, the max-log ratio over N0 in steps of 0.5 and
# saturated at 31, worked out on the symbols of an ideal receiver that knows each burst's carrier,
# phase, timing and amplitude, so they carry exactly the channel's noise, with the channel's N0
# (llr_ideal.txt). The block's LLRs are signed by the sent bit and averaged per modulation and bit
# position over the same symbols, as is the reference.
LLR_MAX = 31


def spec_llr(y, points, bits, n0):
    """LLRs of one symbol in half steps, b0 first, by the specification's max-log ratio."""
    distances = [abs(y - point) ** 2 for point in points]
    values = []
    for bit in range(bits):
        ones = min(d for label, d in enumerate(distances) if (label >> bit) & 1)
        zeros = min(d for label, d in enumerate(distances) if not (label >> bit) & 1)
        half_steps = math.floor(2 * (ones - zeros) / n0 + 0.5)
        values.append(max(-LLR_MAX, min(LLR_MAX, half_steps)))
    return values


def read_llr_lines(path):
    """Frame and index to the LLRs of a packets_out.txt or model_llr.txt line."""
    llrs = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) not in (4, 5):
                raise ValueError(f"{path} line {number}: unreadable")
            if fields[-1] != "-":
                llrs[(int(fields[0]), int(fields[1]))] = [int(text) for text in fields[-1].split(",")]
    return llrs


def llr_scale(run, case, sums, bursts):
    """Adds the signed LLR sums of one run to sums[(modulation, bit)] = [block, reference, model, symbols]
    and each burst's [modulation, block, reference, wrong signs, the reference's wrong signs, LLRs] to
    bursts; returns what could not be measured."""
    problems = []
    sent = read_bits(f"{case}/packets.txt", 5)
    block = read_llr_lines(f"{run}/packets_out.txt")
    model = read_llr_lines(f"{case}/model_llr.txt") if os.path.exists(f"{case}/model_llr.txt") else {}
    with open(f"{case}/llr_ideal.txt") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) < 5 or int(fields[2]) not in range(len(MODULATIONS)):
                raise ValueError(f"{case}/llr_ideal.txt line {number}: unreadable")
            key, modulation = (int(fields[0]), int(fields[1])), int(fields[2])
            n0, count = float(fields[3]), int(fields[4])
            values = [float(text) for text in fields[5:]]
            if len(values) != 2 * count:
                raise ValueError(f"{case}/llr_ideal.txt line {number}: {len(values) // 2} symbols for {count}")
            bits = modulation + 2
            name = f"frame {key[0]} index {key[1]}"
            if key not in sent or sent[key][0] != count * bits:
                problems.append(f"{name}: no sent bits for {count * bits} LLRs")
                continue
            got = block.get(key)
            if got is None or len(got) != count * bits:
                problems.append(f"{name}: {0 if got is None else len(got)} LLRs in its packet, {count * bits} sent")
                continue
            modelled = model.get(key)
            if modelled is not None and len(modelled) != count * bits:
                modelled = None
            truth = sent[key][1]
            burst = [modulation, 0, 0, 0, 0, count * bits]
            bursts.append(burst)
            for symbol in range(count):
                y = complex(values[2 * symbol], values[2 * symbol + 1])
                reference = spec_llr(y, POINTS[modulation], bits, n0)
                for bit in range(bits):
                    position = symbol * bits + bit
                    sign = -1 if (truth >> position) & 1 else 1
                    entry = sums.setdefault((modulation, bit), [0, 0, 0, 0, 0])
                    entry[0] += sign * got[position]
                    entry[1] += sign * reference[bit]
                    if modelled is not None:
                        entry[2] += sign * modelled[position]
                        entry[4] += 1
                    entry[3] += 1
                    burst[1] += sign * got[position]
                    burst[2] += sign * reference[bit]
                    burst[3] += sign * got[position] < 0
                    burst[4] += sign * reference[bit] < 0
    return problems


def loop_symbol_gains(run, case, gains):
    """Adds each burst's fitted amplitude of the loops' symbols against its sent ones to gains[modulation]."""
    sent = read_sent(f"{case}/symbols.txt")
    probed, _ = read_probe(run)
    codes = {}
    with open(f"{case}/llr_ideal.txt") as handle:
        for line in handle:
            fields = line.split()
            codes[(int(fields[0]), int(fields[1]))] = int(fields[2])
    for key, symbols in sent.items():
        got = probed.get(key)
        if got is None or len(got) != len(symbols) or key not in codes:
            continue
        fit = sum(g * s.conjugate() for g, s in zip(got, symbols)) / sum(abs(s) ** 2 for s in symbols)
        gains.setdefault(codes[key], []).append(abs(fit))


# A burst keeps the sent carrier phase when its wrong signs stay within this many times the ideal
# receiver's, plus CARRIER_KEPT_SLACK of its LLRs; one that loses it for part of the burst has LLRs
# true to the wrong symbols.
CARRIER_KEPT_TIMES = 1.5
CARRIER_KEPT_SLACK = 0.01


def print_llr_carrier(name, bursts):
    """Prints the signed LLR ratio over the bursts that keep the carrier and over those that lose it."""
    keeps = [b[3] <= CARRIER_KEPT_TIMES * b[4] + CARRIER_KEPT_SLACK * b[5] for b in bursts]
    kept = [b for b, keep in zip(bursts, keeps) if keep]
    lost = [b for b, keep in zip(bursts, keeps) if not keep]
    for label, group in (("keep", kept), ("lose", lost)):
        if not group:
            print(f"llr {name} carrier: no burst of {len(bursts)} {label}s it")
            continue
        pooled = sum(b[1] for b in group) / sum(b[2] for b in group)
        ratios = [b[1] / b[2] for b in group if b[2] > 0]
        wrong = [b[3] / b[5] for b in group]
        print(f"llr {name} carrier: {len(group)} of {len(bursts)} bursts {label} it, ratio {pooled:.3f} over them, "
              f"{min(ratios):.3f} to {max(ratios):.3f} by burst, {100 * min(wrong):.1f}% to {100 * max(wrong):.1f}% "
              f"of signs wrong")


def judge_llr_scale(sums, gains, bursts, problems, tolerance):
    """Prints the signed LLR means against the specification's and returns the failures."""
    failures = [f"LLR scale {problem}" for problem in problems]
    for modulation, name in enumerate(MODULATIONS):
        if any(b[0] == modulation for b in bursts):
            print_llr_carrier(name, [b for b in bursts if b[0] == modulation])
        if gains.get(modulation):
            mean = sum(gains[modulation]) / len(gains[modulation])
            print(f"llr {name}: loop symbols at {mean:.3f} of unit amplitude ({20 * math.log10(mean):.2f} dB), "
                  f"{min(gains[modulation]):.3f} to {max(gains[modulation]):.3f} over {len(gains[modulation])} bursts")
        for bit in range(modulation + 2):
            if (modulation, bit) not in sums or not sums[(modulation, bit)][3]:
                failures.append(f"LLR scale {name} b{bit}: no symbols")
                continue
            block, reference, model, count, modelled = sums[(modulation, bit)]
            ratio = block / reference if reference > 0 else float("inf")
            text = f"llr {name} b{bit}: block {block / count:.2f} half steps, specification {reference / count:.2f}, " \
                   f"ratio {ratio:.3f} over {count} symbols"
            if modelled:
                text += f" (model {model / modelled:.2f}, {model / reference:.3f} of the specification's" \
                        f"{'' if modelled == count else f' over {modelled} symbols'})"
            print(text)
            if not abs(ratio - 1) <= tolerance:
                failures.append(f"LLR scale {name} b{bit}: ratio {ratio:.3f}, allowed 1 +/- {tolerance}")
    return failures


# SYMBOL FLOOR BY RATE
def read_burst_details(path):
    """Frame and index to rate, length, RMS level, offset in symbol rates and timing in symbols."""
    details = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) not in (7, 11) or int(fields[2]) not in range(4):
                raise ValueError(f"{path} line {number}: unreadable")
            details[(int(fields[0]), int(fields[1]))] = (int(fields[2]), int(fields[3]), float(fields[4]),
                                                         float(fields[5]), float(fields[6]))
    return details


def describe_burst(item):
    mer, case, key, (rate, length, level, offset, timing) = item
    return (f"{mer:.2f} dB ({case} frame {key[0]} index {key[1]}: {2 << rate} Msym/s, {length} symbols, "
            f"RMS {level:.0f} steps, {100 * offset:+.1f}% of the rate off, {timing:+.3f} symbol)")


def floor_by_rate(details, target):
    """Prints the worst, best and mean MER overall and by rate; returns the failures."""
    failures = []
    groups = [("all rates", details)] + [(f"{2 << rate} Msym/s", [d for d in details if d[3][0] == rate])
                                         for rate in range(4)]
    for name, items in groups:
        if not items:
            failures.append(f"no burst measured at {name}")
            continue
        values = [item[0] for item in items]
        below = sum(value < target for value in values)
        print(f"floor {name}: {len(items)} bursts, {below} under {target} dB, mean {sum(values) / len(values):.2f} dB, "
              f"worst {describe_burst(min(items, key=lambda item: item[0]))}, "
              f"best {describe_burst(max(items, key=lambda item: item[0]))}")
    if len(details) >= TAIL_MIN_BURSTS:
        print_floor_tail([item[0] for item in details])
    return failures


# The low tail of the floor is extrapolated two ways, to say how rare a burst under a level may be.
# Both assume the tail keeps its form beyond the bursts measured, so neither is a bound.
TAIL_MIN_BURSTS = 100
TAIL_FRACTION = 0.2  # lowest share of the bursts in the normal fit of MER in dB
TAIL_THRESHOLD = 0.9  # quantile of the error power above which the Pareto fit runs
TAIL_LEVELS = (32.0, 31.0, 30.0, 29.0)  # dB


def print_floor_tail(values):
    """Prints per-burst shares under TAIL_LEVELS from a normal fit to the lowest MER readings and a
    generalized Pareto fit to the largest error powers."""
    import numpy as np
    from scipy import stats

    ordered = np.sort(np.array(values))
    count = len(ordered)
    low = int(TAIL_FRACTION * count)
    quantiles = stats.norm.ppf((np.arange(1, low + 1) - 0.5) / count)
    fit = stats.linregress(quantiles, ordered[:low])
    normal = [stats.norm.cdf((level - fit.intercept) / fit.slope) for level in TAIL_LEVELS]
    print(f"floor tail normal fit to the lowest {low} of {count}: mean {fit.intercept:.2f} dB, sd {fit.slope:.2f} dB, "
          f"r {fit.rvalue:.4f}; per burst " + ", ".join(f"{share:.1e} under {level:.0f} dB"
                                                       for share, level in zip(normal, TAIL_LEVELS)))
    errors = 10 ** (-ordered / 10)
    threshold = np.quantile(errors, TAIL_THRESHOLD)
    excess = errors[errors > threshold] - threshold
    shape, _, scale = stats.genpareto.fit(excess, floc=0)
    pareto = [(1 - TAIL_THRESHOLD) * stats.genpareto.sf(10 ** (-level / 10) - threshold, shape, 0, scale)
              for level in TAIL_LEVELS]
    print(f"floor tail Pareto fit to the error power above its {TAIL_THRESHOLD:.0%} quantile: shape {shape:.3f}; "
          "per burst " + ", ".join(f"{share:.1e} under {level:.0f} dB" for share, level in zip(pareto, TAIL_LEVELS)))


def mer_db(count, error):
    return 10 * math.log10(count / error) if error > 0 else float("inf")


def rms(values):
    return math.sqrt(sum(values) / len(values)) if values else float("nan")


# FIRST MATCHED-FILTER OUTPUTS
# The block's select outputs (select_out.txt, written with +select_dump) and the model's
# (select_model.txt) differ by the carrier phase of the start frame and a scale, which one complex
# gain fitted on the later outputs takes out. Those later outputs have their whole filter history
# whatever the context's lead, so their residual is the model's own mismatch. Each of the first
# outputs, whose filters reach back before the open, must fit as well as the later ones do: its
# residual within FIRST_OUTPUT_SIGMAS times the later outputs' RMS residual, plus FIRST_OUTPUT_FLOOR
# of their RMS amplitude for the rounding of small outputs.
FIRST_OUTPUT_SIGMAS = 4.0
FIRST_OUTPUT_FLOOR = 0.01
FIRST_OUTPUT_FIT = 64  # outputs from this one on set the gain


def first_outputs(count, folders):
    failures = 0
    for run, case in zip(folders[0::2], folders[1::2]):
        contexts = {}
        with open(os.path.join(run, "symbol_records.txt")) as handle:
            for line in handle:
                frame, index, status, ctx = (int(v) for v in line.split())
                if status == DETECTED:
                    contexts[(frame, index)] = ctx
        block = {}
        with open(os.path.join(run, "select_out.txt")) as handle:
            for line in handle:
                _, ctx, n, _, re, im = (int(v) for v in line.split())
                block.setdefault(ctx, {}).setdefault(n, complex(re, im))
        model = {}
        with open(os.path.join(case, "select_model.txt")) as handle:
            for line in handle:
                frame, index, n, re, im = line.split()
                model.setdefault((int(frame), int(index)), {})[int(n)] = complex(float(re), float(im))
        for key, wanted in sorted(model.items()):
            ctx = contexts.get(key)
            got = block.get(ctx, {})
            later = [n for n in wanted if n >= FIRST_OUTPUT_FIT]
            if ctx is None or any(n not in got for n in wanted) or count > FIRST_OUTPUT_FIT or not later:
                print(f"TARGET first outputs of frame {key[0]} index {key[1]}: not measured")
                failures += 1
                continue
            gain = sum(wanted[n] * got[n].conjugate() for n in later) / sum(abs(got[n]) ** 2 for n in later)
            residual = {n: abs(wanted[n] - gain * got[n]) for n in wanted}
            spread = math.sqrt(sum(residual[n] ** 2 for n in later) / len(later))
            level = math.sqrt(sum(abs(wanted[n]) ** 2 for n in later) / len(later))
            limit = FIRST_OUTPUT_SIGMAS * spread + FIRST_OUTPUT_FLOOR * level
            worst = max(range(count), key=lambda n: residual[n])
            print(f"first outputs of frame {key[0]} index {key[1]} on context {ctx}: worst residual "
                  f"{residual[worst]:.2f} at output {worst}, limit {limit:.2f} (later outputs: residual "
                  f"RMS {spread:.2f}, level {level:.1f})")
            if residual[worst] > limit:
                print(f"TARGET first outputs of frame {key[0]} index {key[1]}: missed")
                failures += 1
    return 1 if failures else 0


def main(arguments):
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--detected-at-least", type=float, help="share of bursts detected, 0 to 1")
    parser.add_argument("--false-under", type=float, help="share of empty apertures detected, 0 to 1")
    parser.add_argument("--ratio-at-most", type=float, help="block RMS over model RMS, arrival and frequency")
    parser.add_argument("--bound-at-most", type=float, help="model RMS over the bound, arrival and frequency")
    parser.add_argument("--mer-within", type=float,
                        help="dB by which the MER of the loops' output symbols may fall below the model's")
    parser.add_argument("--mer-at-least", type=float,
                        help="dB that the MER of the loops' output symbols must reach on every burst")
    parser.add_argument("--by-rate", action="store_true",
                        help="with --mer-at-least, the figures by rate and the worst burst's parameters "
                        "(the case's bursts.txt)")
    parser.add_argument("--llr-scale-within", type=float,
                        help="largest departure from 1 of the mean signed LLR over the specification's "
                        "(llr_ideal.txt), per modulation and bit position")
    parser.add_argument("--esn0-within", type=float,
                        help="dB by which the mean Es/N0 reading of the records may differ from the model's")
    parser.add_argument("--neighbour", action="store_true",
                        help="bursts of neighbour.txt: Es/N0 with the neighbour's leakage and the bit-error bound")
    parser.add_argument("--own-symbols", action="store_true",
                        help="bursts of own_symbols.txt: Es/N0 reading against that of their own loop symbols")
    parser.add_argument("--first-outputs", type=int,
                        help="that many first matched-filter outputs of each context against the model's")
    parser.add_argument("--decisions-as-model", action="store_true",
                        help="every wrong sign of the block also wrong in the model on the same samples "
                        "(model_bits.txt)")
    parser.add_argument("--modulation", choices=MODULATIONS,
                        help="every planned entry of the runs must be of this modulation (modulations.txt)")
    parser.add_argument("folders", nargs="+")
    options = parser.parse_args(arguments)
    if options.by_rate and options.mer_at_least is None:
        parser.error("--by-rate goes with --mer-at-least")
    if len(options.folders) % 2:
        parser.error("run and case folders come in pairs")
    if options.first_outputs:
        return first_outputs(options.first_outputs, options.folders)
    planned = detected = empty = false_detections = missing = 0
    squares = {name: [] for name in FIELDS}
    esn0_gaps = []  # block minus model Es/N0 in dB on common bursts
    paired = {name: ([], []) for name in FIELDS}  # block and model squares on common bursts
    model_squares = {name: ([], []) for name in TIMING_FIELDS}  # model error and bound squares
    mer_count = mer_block = mer_model = 0.0  # symbols and squared errors on bursts both measured
    mer_bursts = []  # (block MER, model MER, frame, index) per burst
    mer_problems = []
    neighbour_failures = []
    own_failures = []
    decision_figures = [0, 0, 0, 0, 0]  # wrong in the block, the model, the block alone, the model alone; compared
    decision_failures = []
    floor_bursts = []  # (MER, frame, index, case) per burst
    floor_problems = []
    floor_details = []  # (MER, case, frame, index, bursts.txt fields) per burst, by rate
    llr_sums = {}  # (modulation, bit): block, reference and model sums, symbols, symbols the model has
    llr_gains = {}  # modulation: fitted amplitude of each burst's loop symbols
    llr_bursts = []  # per burst: modulation, signed LLR sums, wrong signs, LLRs
    llr_problems = []
    unreadable = []  # files that a target needs and that are missing or unreadable
    wrong_bits = compared_bits = 0
    bound_names = set()
    unbounded = 0  # bursts the model detected that have no bound
    no_model_mer = 0  # bursts of symbols.txt without the model's symbol errors
    modulation_count = 0
    wrong_modulation = []
    for run, case in zip(options.folders[0::2], options.folders[1::2]):
        if options.mer_at_least is not None:
            try:
                sent = read_sent(f"{case}/symbols.txt")
                probed, problems = read_probe(run)
            except (OSError, ValueError) as error:
                floor_problems.append(f"MER not measurable: {error}")
                sent, probed, problems = {}, {}, []
            floor_problems += problems
            details = {}
            if options.by_rate:
                try:
                    details = read_burst_details(f"{case}/bursts.txt")
                except (OSError, ValueError) as error:
                    floor_problems.append(f"rates not known: {error}")
            for key, symbols in sorted(sent.items()):
                got = probed.get(key)
                if got is None or len(got) != len(symbols):
                    floor_problems.append(f"frame {key[0]} index {key[1]}: {0 if got is None else len(got)} "
                                          f"symbols from the loops, {len(symbols)} sent")
                    continue
                error = sum(abs(g - s) ** 2 for g, s in zip(got, symbols))
                floor_bursts.append((mer_db(len(symbols), error), key[0], key[1], os.path.basename(case.rstrip("/"))))
                if options.by_rate:
                    if key in details:
                        floor_details.append((floor_bursts[-1][0], os.path.basename(case.rstrip("/")), key,
                                              details[key]))
                    else:
                        floor_problems.append(f"frame {key[0]} index {key[1]}: not in bursts.txt")
        if options.llr_scale_within is not None:
            try:
                llr_problems += llr_scale(run, case, llr_sums, llr_bursts)
                loop_symbol_gains(run, case, llr_gains)
            except (OSError, ValueError) as error:
                llr_problems.append(f"not measurable: {error}")
        if options.neighbour:
            try:
                neighbour_failures += check_neighbour(run, case)
            except (OSError, ValueError) as error:
                neighbour_failures.append(f"not measurable: {error}")
        if options.own_symbols:
            try:
                own_failures += check_own_symbols(run, case)
            except (OSError, ValueError) as error:
                own_failures.append(f"not measurable: {error}")
        if options.decisions_as_model:
            try:
                figures, problems = decisions_against_model(run, case)
                decision_figures = [total + value for total, value in zip(decision_figures, figures)]
                decision_failures += problems
            except (OSError, ValueError) as error:
                decision_failures.append(f"not measurable: {error}")
        if options.mer_within is not None:
            try:
                sent = read_sent(f"{case}/symbols.txt")
                model_errors = read_model_errors(f"{case}/model_mer.txt")
                probed, problems = read_probe(run)
            except (OSError, ValueError) as error:
                mer_problems.append(f"MER not measurable: {error}")
                sent, model_errors, probed, problems = {}, {}, {}, []
            mer_problems += problems
            try:
                errors, compared = bit_errors(run, case)
                wrong_bits += errors
                compared_bits += compared
            except (OSError, ValueError) as error:
                mer_problems.append(f"soft bits not counted: {error}")
            for key, symbols in sent.items():
                got = probed.get(key)
                if got is None or len(got) != len(symbols):
                    mer_problems.append(f"frame {key[0]} index {key[1]}: {0 if got is None else len(got)} "
                                        f"symbols from the loops, {len(symbols)} sent")
                    continue
                if key not in model_errors:
                    no_model_mer += 1
                    continue
                count, model_error = model_errors[key]
                block_error = sum(abs(g - s) ** 2 for g, s in zip(got, symbols))
                mer_count += count
                mer_block += block_error
                mer_model += model_error
                mer_bursts.append((mer_db(count, block_error), mer_db(count, model_error), key[0], key[1]))
        try:
            expected = read_records(f"{case}/records.txt")
            received = read_records(f"{run}/records_out.txt")
            model = read_model(f"{case}/model.txt", needed=options.ratio_at_most is not None
                               or options.bound_at_most is not None or options.esn0_within is not None)
            bounds, bound_name = read_bounds(f"{case}/bounds.txt", needed=options.bound_at_most is not None)
            codes = read_modulations(f"{case}/modulations.txt") if options.modulation else {}
        except (OSError, ValueError) as error:
            unreadable.append(str(error))
            continue
        if bounds:
            bound_names.add(bound_name)
        if options.modulation:
            wanted = MODULATIONS.index(options.modulation)
            for key in expected:
                if codes.get(key) != wanted:
                    wrong_modulation.append(f"{case} frame {key[0]} index {key[1]}: modulation "
                                            f"{'not listed' if key not in codes else MODULATIONS[codes[key]]}")
                else:
                    modulation_count += 1
        for key, (status, values) in expected.items():
            if key not in received:
                missing += 1
                continue
            got_status, got_values = received[key]
            if status == DETECTED:
                planned += 1
                if key in model and key not in bounds:
                    unbounded += 1
                if key in model and key in bounds:
                    for position, name in enumerate(TIMING_FIELDS):
                        if values[position] is not None:
                            model_squares[name][0].append((model[key][position] - values[position]) ** 2)
                            model_squares[name][1].append(bounds[key][position] ** 2)
                if got_status != DETECTED:
                    continue
                detected += 1
                for position, (name, want, got) in enumerate(zip(FIELDS, values, got_values)):
                    if want is None:
                        continue
                    squares[name].append((got - want) ** 2)
                    if key in model:
                        paired[name][0].append((got - want) ** 2)
                        paired[name][1].append((model[key][position] - want) ** 2)
                if key in model and got_values[3] is not None:
                    esn0_gaps.append((got_values[3] - model[key][3]) / 16.0)
            elif status == MISSED:
                empty += 1
                false_detections += got_status == DETECTED

    failures = [f"not measurable: {error}" for error in unreadable]
    if options.modulation:
        print(f"modulation {options.modulation}: {modulation_count} planned entries")
        for problem in wrong_modulation[:10]:
            print(f"modulation: {problem}")
        if wrong_modulation or not modulation_count:
            failures.append(f"{len(wrong_modulation)} planned entries not of modulation {options.modulation}")
    print(f"bursts {planned} detected {detected}", end="")
    print(f" ({100.0 * detected / planned:.2f}%)" if planned else "")
    print(f"empty apertures {empty} false detections {false_detections}", end="")
    print(f" ({100.0 * false_detections / empty:.3f}%)" if empty else "")
    if options.detected_at_least is not None:
        if not planned or detected < options.detected_at_least * planned:
            failures.append(f"detected {detected} of {planned}, target {100 * options.detected_at_least:.1f}%")
    if options.false_under is not None:
        if not empty or false_detections >= options.false_under * empty:
            failures.append(f"false detections {false_detections} in {empty} empty apertures, "
                            f"target under {100 * options.false_under:.1f}%")
    for name in FIELDS:
        if squares[name]:
            print(f"{name} rms error {rms(squares[name]):.2f} over {len(squares[name])} bursts")
        block, model = paired[name]
        ratio = rms(block) / rms(model) if block and rms(model) > 0 else float("inf")
        if block:
            print(f"{name} block {rms(block):.2f} model {rms(model):.2f} ratio {ratio:.3f}"
                  f" over {len(block)} bursts both detected")
        if options.ratio_at_most is not None and name in TIMING_FIELDS:
            if not block or ratio > options.ratio_at_most:
                failures.append(f"{name} block over model ratio {ratio:.3f} over {len(block)} bursts, "
                                f"target {options.ratio_at_most}")
    if esn0_gaps:
        gap = sum(esn0_gaps) / len(esn0_gaps)
        print(f"esn0 block minus model mean {gap:.3f} dB, worst {min(esn0_gaps):.3f} dB over {len(esn0_gaps)} bursts")
    if options.esn0_within is not None:
        if not esn0_gaps or abs(sum(esn0_gaps) / len(esn0_gaps)) > options.esn0_within:
            failures.append(f"mean Es/N0 reading differs from the model's by more than {options.esn0_within} dB"
                            f" over {len(esn0_gaps)} bursts")
    if options.mer_within is not None:
        for problem in mer_problems:
            print(f"symbols: {problem}")
        if mer_bursts:
            block_mer, model_mer = mer_db(mer_count, mer_block), mer_db(mer_count, mer_model)
            worst = min(mer_bursts, key=lambda item: item[0] - item[1])
            print(f"mer block {block_mer:.3f} dB model {model_mer:.3f} dB over {len(mer_bursts)} bursts,"
                  f" worst burst frame {worst[2]} index {worst[3]} block {worst[0]:.3f} model {worst[1]:.3f} dB")
        print(f"hard decisions {wrong_bits} wrong of {compared_bits} soft bits"
              + (f" ({wrong_bits / compared_bits:.2e})" if compared_bits else ""))
        if mer_problems:
            failures.append(f"{len(mer_problems)} symbol problems: symbols lost or not placed")
        if no_model_mer:
            failures.append(f"{no_model_mer} bursts without the model's symbol errors")
        if not mer_bursts:
            failures.append("MER not measured on any burst")
        elif mer_db(mer_count, mer_block) < mer_db(mer_count, mer_model) - options.mer_within:
            failures.append(f"MER below the model's by more than {options.mer_within} dB")
    if options.mer_at_least is not None:
        for problem in floor_problems:
            print(f"symbols: {problem}")
        for mer, frame, index, name in floor_bursts:
            print(f"mer frame {frame} index {index} {mer:.2f} dB in {name}")
        if floor_bursts:
            worst = min(floor_bursts)
            print(f"mer floor worst {worst[0]:.2f} dB, frame {worst[1]} index {worst[2]} in {worst[3]}, "
                  f"over {len(floor_bursts)} bursts")
        if options.by_rate:
            floor_failures = floor_by_rate(floor_details, options.mer_at_least)
            failures += floor_failures
        if floor_problems:
            failures.append(f"{len(floor_problems)} symbol problems: symbols lost or not placed")
        if not floor_bursts:
            failures.append("MER not measured on any burst")
        elif min(floor_bursts)[0] < options.mer_at_least:
            below = sum(burst[0] < options.mer_at_least for burst in floor_bursts)
            failures.append(f"MER under {options.mer_at_least} dB on {below} of {len(floor_bursts)} bursts")
    if bound_names:
        print(f"bound: {', '.join(sorted(bound_names))}")
    if options.bound_at_most is not None:
        if len(bound_names) > 1:
            failures.append(f"the runs hold different bounds: {', '.join(sorted(bound_names))}")
        if unbounded:
            failures.append(f"{unbounded} bursts that the model detected have no bound")
    for name in TIMING_FIELDS:
        errors, bound = model_squares[name]
        ratio = rms(errors) / rms(bound) if errors and rms(bound) > 0 else float("inf")
        if errors:
            print(f"{name} model {rms(errors):.2f} bound {rms(bound):.2f} ratio {ratio:.3f}"
                  f" over {len(errors)} bursts the model detected")
        if options.bound_at_most is not None:
            if not errors or ratio > options.bound_at_most:
                failures.append(f"{name} model over bound ratio {ratio:.3f} over {len(errors)} bursts, "
                                f"target {options.bound_at_most}")
    if options.llr_scale_within is not None:
        failures += judge_llr_scale(llr_sums, llr_gains, llr_bursts, llr_problems, options.llr_scale_within)
    failures += [f"neighbour {failure}" for failure in neighbour_failures]
    failures += [f"own symbols {failure}" for failure in own_failures]
    if options.decisions_as_model:
        block_wrong, model_wrong, block_only, model_only, compared = decision_figures
        print(f"hard decisions wrong of {compared}: block {block_wrong}, model {model_wrong} on the same samples, "
              f"block alone {block_only}, model alone {model_only}")
        failures += [f"decisions {failure}" for failure in decision_failures]
        if not compared:
            failures.append("no hard decision compared with the model's")
        if block_only:
            failures.append(f"{block_only} hard decisions wrong in the block that the model decides right")
    if missing:
        failures.append(f"{missing} expected records missing from the runs")
    for failure in failures:
        print(f"TARGET MISSED: {failure}")
    judged = [options.detected_at_least, options.false_under, options.ratio_at_most, options.bound_at_most,
              options.mer_within, options.mer_at_least, options.esn0_within, options.llr_scale_within]
    if any(target is not None for target in judged) or options.neighbour or options.own_symbols or options.modulation \
            or options.decisions_as_model:
        print("TARGETS MET" if not failures else "TARGETS NOT MET")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
