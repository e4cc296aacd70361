#!/usr/bin/env python3
# ============================================================================
# check.py : verdict and figures of the layout runs
# ============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
FIELDS = {
    "design": str,
    "cells": int,
    "macros": int,
    "area_um2": float,
    "die_width_um": float,
    "die_height_um": float,
    "unrouted_nets": int,
    "grid_faults": int,
}
for corner in CORNERS:
    FIELDS[f"setup_{corner}"] = float
    FIELDS[f"hold_{corner}"] = float

# Lines of the router's DRC report. Each violation opens with its type.
DRC_ENTRY = re.compile(r"^\s*violation type:")
DRC_DETAIL = re.compile(r"^\s*(srcs:|congestion information:|bbox\s*=|comment:)")


def read_layout_report(path):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        words = line.split()
        if len(words) != 2 or words[0] not in FIELDS or words[0] in values:
            raise ValueError(f"{path}:{number}: line not understood: {line}")
        try:
            values[words[0]] = FIELDS[words[0]](words[1])
        except ValueError:
            raise ValueError(f"{path}:{number}: bad value: {line}")
    missing = [name for name in FIELDS if name not in values]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    return values


def count_drc(path):
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if DRC_ENTRY.match(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ValueError(f"{path}:{number}: line not understood: {line}")
    return count


def judge(run_dir):
    """Returns the figures of one run and the list of its faults."""
    faults = []
    figures = {"run": run_dir.name}

    try:
        figures["time"] = int((run_dir / "time").read_text().split()[0])
    except (OSError, ValueError, IndexError):
        faults.append("no run time")

    try:
        rc = (run_dir / "run.rc").read_text().strip()
    except OSError:
        rc = None
    if rc is None:
        faults.append("no exit code")
    elif rc != "0":
        faults.append(f"flow exit {rc}, see the logs in {run_dir}")

    try:
        figures.update(read_layout_report(run_dir / "layout.rpt"))
    except (OSError, ValueError) as error:
        faults.append(f"layout report: {error}")
        return figures, faults

    if not (run_dir / "routed.v").is_file():
        faults.append("no routed netlist")

    # Equivalence of the routed netlist with the RTL
    try:
        equiv_rc = (run_dir / "equiv.rc").read_text().strip()
    except OSError:
        equiv_rc = None
    if equiv_rc is None:
        figures["equiv"] = "-"
        faults.append("no equivalence verdict")
    elif equiv_rc != "0":
        figures["equiv"] = "FAIL"
        faults.append(f"routed netlist not proved equal to the RTL, see {run_dir / 'equiv.txt'}")
    else:
        figures["equiv"] = "equal"

    # The router writes its DRC report also when it is empty.
    try:
        figures["drc"] = count_drc(run_dir / "5_route_drc.rpt")
    except OSError:
        faults.append("no DRC report of the router")
    except ValueError as error:
        faults.append(f"DRC report: {error}")

    if figures["unrouted_nets"] != 0:
        faults.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["grid_faults"] != 0:
        faults.append(f"{figures['grid_faults']} supply nets not joined")
    if figures.get("drc", 0) != 0:
        faults.append(f"{figures['drc']} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures[f"{check}_{corner}"]
            if slack < 0:
                faults.append(f"{check} slack {slack:.3f} ns at the {corner} corner")
    return figures, faults


def cell(figures, name, form):
    return form.format(figures[name]) if name in figures else "-"


def main():
    if len(sys.argv) < 2:
        print("usage: check.py RUN_DIR...", file=sys.stderr)
        return 2

    header = ("run", "cells", "macros", "area um2", "setup slow", "hold slow",
              "setup fast", "hold fast", "unrouted", "drc", "equivalence", "time s",
              "verdict")
    rows = []
    failed = 0
    for name in sys.argv[1:]:
        figures, faults = judge(Path(name))
        failed += bool(faults)
        rows.append((
            (figures["run"],
             cell(figures, "cells", "{:d}"),
             cell(figures, "macros", "{:d}"),
             cell(figures, "area_um2", "{:.0f}"),
             cell(figures, "setup_slow", "{:.3f}"),
             cell(figures, "hold_slow", "{:.3f}"),
             cell(figures, "setup_fast", "{:.3f}"),
             cell(figures, "hold_fast", "{:.3f}"),
             cell(figures, "unrouted_nets", "{:d}"),
             cell(figures, "drc", "{:d}"),
             cell(figures, "equiv", "{}"),
             cell(figures, "time", "{:d}"),
             "pass" if not faults else "FAIL"),
            faults))

    widths = [max(len(header[i]), *(len(row[i]) for row, _ in rows))
              for i in range(len(header))]
    line = "  ".join(f"{{:>{width}}}" for width in widths)
    print(line.format(*header))
    for row, _ in rows:
        print(line.format(*row))
    for row, faults in rows:
        for fault in faults:
            print(f"{row[0]}: {fault}")
    print(f"pnr: {len(rows) - failed} of {len(rows)} runs pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
