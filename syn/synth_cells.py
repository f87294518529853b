#!/usr/bin/env python3
"""Tabulate the unit synthesis runs and check each against the cell limit."""

import argparse
import os
import re
import sys

CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells\s*$")
MACRO = re.compile(r"^\s*(\d+)\s+\S+\s+(fake\w+)\s*$")


def read_stat(path, top):
    """Return (cells, {macro: count}) of the top module in a Yosys stat report."""
    cells = None
    macros = {}
    inside = False
    with open(path) as handle:
        for line in handle:
            if line.startswith("=== "):
                inside = line.strip() == f"=== {top} ==="
                continue
            if not inside:
                continue
            match = CELLS.match(line)
            if match and cells is None:
                cells = int(match.group(1))
            match = MACRO.match(line)
            if match:
                macros[match.group(2)] = int(match.group(1))
    return cells, macros


def first_error(path):
    """Return the flow's own error message, or else the first error line."""
    with open(path, errors="replace") as handle:
        lines = [line.strip() for line in handle]
    for marker in ("Error: ", "ERROR: "):
        for line in lines:
            if line.startswith(marker) and "TCL interpreter" not in line:
                return line
    for line in lines:
        if "ERROR" in line or "Error" in line:
            return line
    return "no error line in the flow log"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--limit", type=int, required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--builds", required=True)
    args = parser.parse_args()

    failed = 0
    rows = []
    for build in args.builds.split():
        for unit in args.units.split():
            top = f"pkd_{unit}"
            run = os.path.join(args.dir, f"{unit}_{build}")
            stat = os.path.join(run, "reports", "asap7", top, "base", "synth_stat.txt")
            rc_path = os.path.join(run, "flow.rc")
            rc = open(rc_path).read().strip() if os.path.exists(rc_path) else "missing"
            if rc != "0" or not os.path.exists(stat):
                log = os.path.join(run, "flow.log")
                reason = first_error(log) if os.path.exists(log) else "not run"
                rows.append((unit, build, "-", "-", f"FAIL ({reason})"))
                failed += 1
                continue
            cells, macros = read_stat(stat, top)
            if cells is None:
                rows.append((unit, build, "-", "-", "FAIL (no cell count in report)"))
                failed += 1
                continue
            macro_text = " ".join(f"{count}x{name}" for name, count in sorted(macros.items()))
            if cells < args.limit:
                status = "under limit"
            else:
                status = f"OVER {args.limit}"
                failed += 1
            rows.append((unit, build, str(cells), macro_text or "none", status))

    print(f"{'unit':6} {'build':6} {'cells':>8}  {'macros':40} status")
    for unit, build, cells, macros, status in rows:
        print(f"{unit:6} {build:6} {cells:>8}  {macros:40} {status}")
    with open(os.path.join(args.dir, "summary.txt"), "w") as handle:
        for row in rows:
            handle.write("\t".join(row) + "\n")
    if failed:
        print(f"synth: {failed} of {len(rows)} runs failed or exceeded {args.limit} cells")
        return 1
    print(f"synth: all {len(rows)} runs under {args.limit} cells")
    return 0


if __name__ == "__main__":
    sys.exit(main())
