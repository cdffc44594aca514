#!/usr/bin/env python3
"""Write SOURCE to TARGET with the table's line LINE replaced: OLD becomes NEW, indent kept.

Usage: apply.py SOURCE TARGET LINE OLD NEW
A line moved by a later edit is found again by its text, if that text is unique.
Exits 1 when the old text is gone.
"""
import sys

source, target, line, old, new = sys.argv[1], sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]
lines = open(source).read().split("\n")
if line > len(lines) or lines[line - 1].strip() != old:
    same = [number for number, text in enumerate(lines, 1) if text.strip() == old]
    if len(same) != 1:
        sys.exit(1)
    line = same[0]
indent = lines[line - 1][: len(lines[line - 1]) - len(lines[line - 1].lstrip())]
lines[line - 1] = indent + new
open(target, "w").write("\n".join(lines))
