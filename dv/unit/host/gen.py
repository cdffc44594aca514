#!/usr/bin/env python3
"""Register list for the host testbench, read from the interface specification."""

import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "sw"))
import gen_regs  # noqa: E402

ACCESS = {"RO": 0, "RW": 1, "WO": 2, "RW1C": 3}


def main():
    outdir = pathlib.Path(sys.argv[1])
    regs = gen_regs.registers((ROOT / "doc" / "interface.rst").read_text())
    lines = []
    for reg in regs:
        if reg["name"] == "PLAN_WINDOW":
            continue
        reset = reg["reset"] if reg["reset"] is not None else 0
        has_reset = 1 if reg["reset"] is not None else 0
        lines.append(
            f"{reg['address']:05x} {ACCESS[reg['access']]} {has_reset} {reset:08x} "
            f"{reg['mask']:08x} {reg['name']}"
        )
    (outdir / "regs.txt").write_text("\n".join(lines) + "\n")
    print(f"{len(lines)} registers")


if __name__ == "__main__":
    main()
