"""Pick the fault for each drawn line from the fixed operator list and print table rows."""
import re
import sys

# FIXED OPERATOR LIST
# First entry whose pattern occurs in the line wins, applied at its first occurrence.
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<=[^<>=!-])>(?=[^>=])", ">="),
    (r"(?<=[^<>=!])<(?=[^<=])", "<="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<==) *!", " "),
]

TESTS = {}
for line in open("dv/mutants/unit_tests.txt"):
    fields = line.split()
    if len(fields) == 2:
        TESTS[fields[0]] = fields[1]

rows = open("dv/mutants/table.tsv").read().count("\n") - 1
for entry in sys.stdin:
    unit, location, text = entry.rstrip("\n").split(":", 2)
    unit, path = unit.split(" ")
    lineno = int(location)
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            new = text[: match.start()] + replacement + text[match.end():]
            break
    else:
        continue
    rows += 1
    print("\t".join([f"M{rows:02d}", path, str(lineno), text.strip(), new.strip(), TESTS[unit]]))
