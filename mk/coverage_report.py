#!/usr/bin/env python3

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

FIELD_START = "\x01"
VALUE_START = "\x02"
COUNTED_TYPES = ("line", "branch")


def read_exclusions(path):
    # A pattern is a file pattern, or a file and the text of one of its lines
    # joined by "@", the text written without spaces. A line exclusion drops the
    # points that start on that line, or only those of one arm (if, else, case)
    # when a further "@" names it.
    files = []
    lines = {}
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            raise ValueError(f"{path}:{number}: an exclusion needs a pattern and a reason")
        source, sep, anchor = fields[0].partition("@")
        if not sep:
            files.append(source)
            continue
        anchor, _, arm = anchor.partition("@")
        found = [index for index, line in enumerate(pathlib.Path(source).read_text().splitlines(), start=1)
                 if anchor in "".join(line.split())]
        if len(found) != 1:
            raise ValueError(f"{path}:{number}: '{anchor}' is on {len(found)} lines of {source}, not one")
        lines[(source, found[0], arm)] = fields[0]
    if not files and not lines:
        raise ValueError(f"{path}: no exclusions read")
    return files, lines


def parse_point(line, source):
    # A point line is C '<key>' <count>, the key being fields that each start
    # with \x01 and hold a name, \x02 and a value.
    if not line.startswith("C '"):
        raise ValueError(f"{source}: unparsed line: {line[:80]!r}")
    key, _, count = line[3:].rpartition("' ")
    fields = {}
    for field in key.split(FIELD_START)[1:]:
        name, sep, value = field.partition(VALUE_START)
        if not sep:
            raise ValueError(f"{source}: unparsed field in: {line[:80]!r}")
        fields[name] = value
    for name in ("f", "l", "t"):
        if name not in fields:
            raise ValueError(f"{source}: point without '{name}': {line[:80]!r}")
    return fields, int(count)


def read_cover_log(path):
    # The testbench prints "cover <name> <count>" for each of its cover points,
    # then "cover points hit: <hit> of <count>".
    counts = {}
    total = None
    for text in path.read_text(errors="replace").splitlines():
        summary = re.fullmatch(r"cover points hit: (\d+) of (\d+)", text.strip())
        if summary:
            total = int(summary.group(2))
            continue
        point = re.fullmatch(r"cover (.+?)\s+(\d+)", text.strip())
        if point:
            counts[point.group(1)] = int(point.group(2))
    if total is None or total != len(counts) or total == 0:
        raise ValueError(f"{path}: cover point counts missing or incomplete")
    return counts


def known_name(point):
    return "cover_" + point.replace(" ", "_")


def span_lines(fields):
    span = fields.get("S")
    if not span:
        return [int(fields["l"])]
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def unit_of(path):
    parts = pathlib.PurePosixPath(path).parts
    return parts[1] if len(parts) > 2 else "top"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage_file", type=pathlib.Path)
    parser.add_argument("--exclude", type=pathlib.Path, required=True)
    parser.add_argument("--line-target", type=float, required=True)
    parser.add_argument("--branch-target", type=float, required=True)
    parser.add_argument("--missed", type=pathlib.Path, help="write the missed lines and branches here")
    parser.add_argument("--cover-logs", type=pathlib.Path, nargs="*", default=[],
                        help="run logs of the passing top-level cases")
    parser.add_argument("--known", nargs="*", default=[], help="names in the known-issues list")
    args = parser.parse_args()

    exclusions, line_exclusions = read_exclusions(args.exclude)
    line_excluded = collections.Counter()
    text = args.coverage_file.read_text(encoding="utf-8", errors="strict")
    rows = text.splitlines()
    if not rows or not rows[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{args.coverage_file}: not a coverage file")

    # MERGE INSTANCES
    # Every instance of a module, and every parameter set of it, adds to the
    # same source point, so a point counts as hit if any instance hit it.
    points = collections.defaultdict(int)
    attached = collections.defaultdict(set)
    excluded_files = set()
    for row in rows[1:]:
        if not row.strip() or row.startswith("#"):
            continue
        fields, count = parse_point(row, args.coverage_file)
        path = fields["f"]
        if fields["t"] not in COUNTED_TYPES or not path.startswith("rtl/"):
            continue
        if any(fnmatch.fnmatch(path, pattern) for pattern in exclusions):
            excluded_files.add(path)
            continue
        excluded_by = (line_exclusions.get((path, int(fields["l"]), ""))
                       or line_exclusions.get((path, int(fields["l"]), fields.get("o", ""))))
        if excluded_by:
            line_excluded[excluded_by] += 1
            continue
        point = (path, int(fields["l"]), fields.get("n", "0"), fields["t"], fields.get("o", ""))
        points[point] += count
        for number in span_lines(fields):
            attached[(path, number)].add(point)

    # FIGURES BY UNIT
    # A line is hit when every point attached to it was hit, which is how
    # verilator_coverage annotates a line. Branches are the points of type branch.
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (path, number), line_points in sorted(attached.items()):
        figures = totals[unit_of(path)]
        figures[0] += 1
        if all(points[point] > 0 for point in line_points):
            figures[1] += 1
        else:
            missed.append(f"{path}:{number}: line")
    for point, count in sorted(points.items()):
        if point[3] != "branch":
            continue
        figures = totals[unit_of(point[0])]
        figures[2] += 1
        if count > 0:
            figures[3] += 1
        else:
            missed.append(f"{point[0]}:{point[1]}: branch {point[4]} (column {point[2]})")

    if args.missed:
        args.missed.write_text("".join(item + "\n" for item in missed))

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    print(f"{'unit':<10} {'lines':>15} {'branches':>19}")
    all_lines = all_lines_hit = all_branches = all_branches_hit = 0
    for unit in sorted(totals):
        lines, lines_hit, branches, branches_hit = totals[unit]
        all_lines += lines
        all_lines_hit += lines_hit
        all_branches += branches
        all_branches_hit += branches_hit
        print(f"{unit:<10} {lines_hit:>6}/{lines:<6} {percent(lines_hit, lines):5.1f}%"
              f" {branches_hit:>6}/{branches:<6} {percent(branches_hit, branches):5.1f}%")
    line_figure = percent(all_lines_hit, all_lines)
    branch_figure = percent(all_branches_hit, all_branches)
    print(f"{'total':<10} {all_lines_hit:>6}/{all_lines:<6} {line_figure:5.1f}%"
          f" {all_branches_hit:>6}/{all_branches:<6} {branch_figure:5.1f}%")
    print(f"excluded files: {len(excluded_files)}, excluded lines: {len(line_exclusions)}"
          f" holding {sum(line_excluded.values())} points")
    stale = [anchor for anchor in line_exclusions.values() if not line_excluded[anchor]]

    # COVER POINTS
    # Counts of the testbench cover points are summed over the passing cases.
    # A point never hit fails unless the known-issues list names it.
    if not args.cover_logs:
        print("FAIL: no run log of a passing top-level case to read cover points from")
        return 1
    cover_hits = {}
    cover_cases = collections.Counter()
    names = None
    for log in args.cover_logs:
        counts = read_cover_log(log)
        if names is None:
            names = list(counts)
        elif list(counts) != names:
            raise ValueError(f"{log}: cover points differ from those of {args.cover_logs[0]}")
        for name, count in counts.items():
            cover_hits[name] = cover_hits.get(name, 0) + count
            cover_cases[name] += 1 if count else 0
    print(f"\ncover points over {len(args.cover_logs)} passing top-level cases")
    print(f"{'cover point':<28} {'hits':>10} {'cases':>6}")
    missed_points = []
    known = set(args.known)
    for name in names:
        if cover_hits[name]:
            state = ""
        elif known_name(name) in known:
            state = f"missed, known issue {known_name(name)}"
        else:
            state = "MISSED"
            missed_points.append(name)
        print(f"{name:<28} {cover_hits[name]:>10} {cover_cases[name]:>6}  {state}".rstrip())

    # VERDICT
    if all_lines == 0 or all_branches == 0:
        print("FAIL: no line or branch points of the RTL were found")
        return 1
    failed = False
    for anchor in stale:
        print(f"FAIL: the excluded line {anchor} holds no coverage point")
        failed = True
    for name in missed_points:
        print(f"FAIL: cover point '{name}' was never hit and is not a known issue ({known_name(name)})")
        failed = True
    if line_figure < args.line_target:
        print(f"FAIL: line coverage {line_figure:.1f}% is below {args.line_target:g}%")
        failed = True
    if branch_figure < args.branch_target:
        print(f"FAIL: branch coverage {branch_figure:.1f}% is below {args.branch_target:g}%")
        failed = True
    if not failed:
        print("coverage targets and cover points met")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError, UnicodeDecodeError) as error:
        print(f"FAIL: {error}")
        sys.exit(2)
