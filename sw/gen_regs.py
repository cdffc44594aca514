#!/usr/bin/env python3
"""Write the C register header from the register and lookahead tables of the interface specification."""

import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[1]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "jh_regs.h"


def table_rows(text):
    """Rows of the list-table that follows the Registers heading."""
    start = text.index("\nRegisters\n---------")
    body = text[start:]
    rows = []
    cell = None
    row = None
    for line in body.splitlines():
        if line.startswith("   * - "):
            row = [line[7:].strip()]
            rows.append(row)
        elif line.startswith("     - ") and row is not None:
            row.append(line[7:].strip())
        elif line.startswith("       ") and row is not None and line.strip():
            row[-1] = (row[-1] + " " + line.strip()).strip()
        elif row is not None and line and not line.startswith(" "):
            break
    return rows[1:]


def arm_leads(text):
    """A(r) in ticks for rate codes 0 to 3, from the Arming lookahead table."""
    start = text.index(".. list-table:: Arming lookahead")
    leads = {}
    row = None
    for line in text[start:].splitlines()[1:]:
        if line.startswith("   * - "):
            row = [line[7:].strip()]
        elif line.startswith("     - ") and row is not None:
            row.append(line[7:].strip())
            if len(row) == 3:
                match = re.match(r"(\d) \(", row[0])
                if match:
                    leads[int(match.group(1))] = int(row[2].replace(",", ""))
        elif line and not line.startswith(" "):
            break
    if sorted(leads) != [0, 1, 2, 3]:
        raise SystemExit("the Arming lookahead table does not give A(r) for rate codes 0 to 3")
    return [leads[rate] for rate in range(4)]


def field_mask(fields, previous):
    if fields.startswith("same"):
        return previous
    mask = 0
    for item in re.split(r"[,;]\s", fields):
        match = re.match(r"(\d+)(?::(\d+))?(\s|$)", item.strip())
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            mask |= ((1 << (high - low + 1)) - 1) << low
    return mask if mask else 0xFFFFFFFF


def named_fields(fields):
    named = []
    for item in re.split(r"[,;]\s", fields):
        match = re.match(r"(\d+)(?::(\d+))?\s+``(\w+)``", item.strip())
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            named.append((match.group(3), high, low))
    return named


def row_resets(text, name):
    """Reset value of each row of a register array, from the table after its reset paragraph."""
    start = text.index(f"``{name}`` has ")
    body = text[text.index(".. list-table::", start):]
    table = []
    for line in body.splitlines()[1:]:
        if line.startswith("   * - "):
            table.append([line[7:].strip()])
        elif line.startswith("     - ") and table:
            table[-1].append(line[7:].strip())
        elif line and not line.startswith(" "):
            break
    resets = {}
    for column, heading in enumerate(table[0][1:], start=1):
        match = re.search(r"rows (\d+) to (\d+)", heading)
        if match is None:
            raise SystemExit(f"the reset table of {name} has no row range in '{heading}'")
        first, last = int(match.group(1)), int(match.group(2))
        if len(table) - 1 != last - first + 1:
            raise SystemExit(f"the reset table of {name} does not give rows {first} to {last}")
        for index, row in enumerate(table[1:]):
            resets[first + index] = int(row[column], 0)
    if sorted(resets) != list(range(len(resets))):
        raise SystemExit(f"the reset table of {name} does not give rows 0 to n")
    return [resets[r] for r in range(len(resets))]


def registers(spec_text):
    """One entry per register; an array such as LOOP_GAINS gives one entry per row."""
    regs = []
    previous = 0xFFFFFFFF
    for row in table_rows(spec_text):
        address, name, access, reset, fields = (row + [""] * 5)[:5]
        array = re.match(r"``(\w+)`` row ``r``", name)
        name = name.strip("`").upper().replace(" ", "_")
        mask = field_mask(fields, previous)
        previous = mask
        if array:
            base = re.match(r"(0x[0-9A-Fa-f]+) \+ 4 r$", address)
            if base is None:
                raise SystemExit(f"the address of {array.group(1)} is not understood")
            for r, value in enumerate(row_resets(spec_text, array.group(1))):
                regs.append(
                    {
                        "address": int(base.group(1), 0) + 4 * r,
                        "name": f"{array.group(1)}_{r}",
                        "array": array.group(1),
                        "row": r,
                        "access": access,
                        "reset": value,
                        "mask": mask,
                        "fields": named_fields(fields),
                    }
                )
            continue
        reset_value = int(reset.replace(",", ""), 0) if reset else None
        regs.append(
            {
                "address": int(address, 0),
                "name": name,
                "access": access,
                "reset": reset_value,
                "mask": mask,
                "fields": named_fields(fields),
            }
        )
    return regs


def header(regs, leads):
    lines = [
        "/* Generated by sw/gen_regs.py from the register and lookahead tables of doc/interface.rst. */",
        "#ifndef JH_REGS_H",
        "#define JH_REGS_H",
        "",
        "/* Arming lookahead A(rate) in ticks, by rate code */",
    ]
    for rate, lead in enumerate(leads):
        lines.append(f"#define JH_ARM_LEAD_RATE{rate}_TICKS {lead}u")
    lines.append(f"#define JH_ARM_LEAD_MAX_TICKS {max(leads)}u")
    lines.append("")
    for reg in regs:
        if "array" in reg:
            prefix = f"JH_{reg['array']}"
            if reg["row"] == 0:
                rows = sum(1 for other in regs if other.get("array") == reg["array"])
                lines.append(f"#define {prefix}_ROWS {rows}u")
                lines.append(
                    f"#define {prefix}_ADDR(row) (0x{reg['address']:05X}u + 4u * (row)) "
                    f"/* {reg['access']} */"
                )
                lines.append(f"#define {prefix}_MASK 0x{reg['mask']:08X}u")
                for field, high, low in reg["fields"]:
                    width_mask = (1 << (high - low + 1)) - 1
                    lines.append(f"#define {prefix}_{field}_SHIFT {low}u")
                    lines.append(f"#define {prefix}_{field}_MASK 0x{width_mask << low:08X}u")
            lines.append(f"#define {prefix}_RESET_ROW{reg['row']} 0x{reg['reset']:08X}u")
            if reg["row"] == rows - 1:
                lines.append("")
            continue
        prefix = f"JH_{reg['name']}"
        lines.append(f"#define {prefix}_ADDR 0x{reg['address']:05X}u /* {reg['access']} */")
        if reg["name"] == "PLAN_WINDOW":
            lines.append(f"#define {prefix}_ENTRY_BYTES 16u")
            lines.append(
                f"#define {prefix}_WORD(entry, word) "
                f"({prefix}_ADDR + 16u * (entry) + 4u * (word))"
            )
            continue
        lines.append(f"#define {prefix}_MASK 0x{reg['mask']:08X}u")
        if reg["reset"] is not None:
            lines.append(f"#define {prefix}_RESET 0x{reg['reset']:08X}u")
        for field, high, low in reg["fields"]:
            width_mask = (1 << (high - low + 1)) - 1
            lines.append(f"#define {prefix}_{field}_SHIFT {low}u")
            lines.append(f"#define {prefix}_{field}_MASK 0x{width_mask << low:08X}u")
        lines.append("")
    lines.append("#endif")
    return "\n".join(lines) + "\n"


def main():
    text = SPEC.read_text()
    out = pathlib.Path(sys.argv[1]) if len(sys.argv) > 1 else HEADER
    out.write_text(header(registers(text), arm_leads(text)))


if __name__ == "__main__":
    main()
