import json
import sys
from pathlib import Path

# A unit passes only if every stage exited 0, every figure was found and
# parsed, every net is routed, the router left no violation and no slack is
# negative at either corner.
STAGES = ["synth", "flow", "signoff", "eq", "gl"]
SIGNOFF_KEYS = [f"{corner}_{check}_{figure}" for corner in ("wc", "bc")
                for check in ("setup", "hold") for figure in ("wns", "tns")]
COLUMNS = ["unit", "synth_cells", "cells", "macros", "area_um2", "util_pct", "unrouted", "drc",
           "wc_wns", "wc_tns", "wc_hold", "bc_wns", "bc_tns", "bc_hold",
           "equivalence", "reset_x", "wall_s", "result"]


def read_value(path):
    try:
        return path.read_text().strip()
    except OSError:
        return None


def read_metrics(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return {}


def unit_row(pnr_dir, unit):
    unit_dir = pnr_dir / unit
    logs = unit_dir / "flow" / "logs" / "asap7" / f"jh_{unit}" / "base"
    faults = []
    row = {"unit": unit}

    # stages
    wall = 0
    for stage in STAGES:
        rc = read_value(unit_dir / f"{stage}.rc")
        if rc is None:
            faults.append(f"{stage} not run")
        elif rc != "0":
            faults.append(f"{stage} exit {rc}")
        seconds = read_value(unit_dir / f"{stage}.time")
        wall += int(seconds) if seconds and seconds.isdigit() else 0
    row["wall_s"] = str(wall)

    # cells, area and utilization after layout
    final = read_metrics(logs / "6_report.json")
    synth = read_value(unit_dir / "synth" / "results.txt") or ""
    cells = [line.split()[1] for line in synth.splitlines() if line.startswith("cells ")]
    row["synth_cells"] = cells[0] if cells else "-"
    for column, key, scale in (("cells", "finish__design__instance__count__stdcell", 1),
                               ("macros", "finish__design__instance__count__macros", 1),
                               ("area_um2", "finish__design__instance__area", 1),
                               ("util_pct", "finish__design__instance__utilization", 100)):
        if key in final:
            row[column] = f"{final[key] * scale:.0f}"
        else:
            row[column] = "-"
            faults.append(f"no {key}")

    # router violations
    route = read_metrics(logs / "5_2_route.json")
    drc = route.get("detailedroute__route__drc_errors")
    if drc is None:
        row["drc"] = "-"
        faults.append("no DRC count")
    else:
        row["drc"] = str(drc)
        if drc != 0:
            faults.append(f"{drc} DRC violations")

    # sign-off figures
    figures = {}
    signoff = read_value(unit_dir / "signoff.txt")
    for line in (signoff or "").splitlines():
        words = line.split()
        if len(words) != 2:
            faults.append(f"unparsed sign-off line '{line}'")
            continue
        try:
            figures[words[0]] = float(words[1])
        except ValueError:
            faults.append(f"unparsed sign-off line '{line}'")
    for key in SIGNOFF_KEYS + ["unrouted_nets"]:
        if key not in figures:
            faults.append(f"no {key}")
    unrouted = figures.get("unrouted_nets")
    row["unrouted"] = "-" if unrouted is None else f"{unrouted:.0f}"
    if unrouted:
        faults.append(f"{unrouted:.0f} nets unrouted")
    for corner in ("wc", "bc"):
        for column, key in ((f"{corner}_wns", f"{corner}_setup_wns"),
                            (f"{corner}_tns", f"{corner}_setup_tns"),
                            (f"{corner}_hold", f"{corner}_hold_wns")):
            value = figures.get(key)
            row[column] = "-" if value is None else f"{value:.1f}"
            if value is not None and value < 0:
                faults.append(f"{key} {value:.1f} ps")
        hold_tns = figures.get(f"{corner}_hold_tns")
        if hold_tns is not None and hold_tns < 0:
            faults.append(f"{corner}_hold_tns {hold_tns:.1f} ps")

    # equivalence
    eq_rc = read_value(unit_dir / "eq.rc")
    row["equivalence"] = {None: "not run", "0": "equal", "1": "different"}.get(eq_rc, f"no answer ({eq_rc})")

    gl_rc = read_value(unit_dir / "gl.rc")
    row["reset_x"] = {None: "not run", "0": "known"}.get(gl_rc, "FAIL")

    row["result"] = "pass" if not faults else "FAIL"
    return row, faults


def main():
    pnr_dir = Path(sys.argv[1])
    units = sys.argv[2:]
    if not units:
        print("no units given")
        return 1
    rows = [unit_row(pnr_dir, unit) for unit in units]
    widths = {c: max(len(c), *(len(r[c]) for r, _ in rows)) for c in COLUMNS}
    print("  ".join(c.ljust(widths[c]) for c in COLUMNS))
    for row, faults in rows:
        print("  ".join(row[c].ljust(widths[c]) for c in COLUMNS))
    for row, faults in rows:
        for fault in faults:
            print(f"{row['unit']}: {fault}")
    failed = sum(1 for _, faults in rows if faults)
    print(f"layout: {len(rows) - failed} units pass, {failed} fail")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
