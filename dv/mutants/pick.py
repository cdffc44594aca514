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

# File name prefix to the test that should catch a fault there, longest prefix first.
TESTS = []
for line in open("dv/mutants/unit_tests.txt"):
    fields = line.split("#")[0].split()
    if len(fields) == 2:
        TESTS.append((fields[0], fields[1]))
TESTS.sort(key=lambda item: -len(item[0]))


def test_for(path):
    name = path.rsplit("/", 1)[-1]
    for prefix, test in TESTS:
        if name.startswith(prefix):
            return test
    raise SystemExit(f"no test named for {path}")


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
    print("\t".join([f"M{rows:02d}", path, str(lineno), text.strip(), new.strip(), test_for(path)]))
