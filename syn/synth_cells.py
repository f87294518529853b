#!/usr/bin/env python3
"""Tabulate the unit synthesis and timing runs and check each against the cell limit, the clock and the
boundary budget."""

import argparse
import os
import re
import sys

MACRO = re.compile(r"^\s*(\d+)\s+\S+\s+(fake\w+)\s*$")
TIMING_KEYS = ("cells", "area", "wns", "tns", "start", "end", "depth",
               "port_wns", "port_start", "port_end", "port_depth", "flop_ports", "flop_logic")


def read_macros(path, top):
    """Return {macro: count} of the top module in a Yosys stat report."""
    macros = {}
    inside = False
    with open(path) as handle:
        for line in handle:
            if line.startswith("=== "):
                inside = line.strip() == f"=== {top} ==="
            elif inside:
                match = MACRO.match(line)
                if match:
                    macros[match.group(2)] = int(match.group(1))
    return macros


def read_timing(path):
    """Return the figures of a timing report, or a reason why it cannot be used."""
    figures = {}
    with open(path) as handle:
        for line in handle:
            key, _, value = line.strip().partition(" ")
            if key not in TIMING_KEYS or not value or key in figures:
                return f"unparsed timing line '{line.strip()}'"
            figures[key] = value
    missing = [key for key in TIMING_KEYS if key not in figures]
    if missing:
        return "timing report lacks " + ", ".join(missing)
    try:
        figures["cells"] = int(figures["cells"])
        for key in ("depth", "port_depth", "flop_ports", "flop_logic"):
            figures[key] = int(figures[key])
        for key in ("area", "wns", "tns", "port_wns"):
            figures[key] = float(figures[key])
    except ValueError:
        return "timing report has a malformed number"
    return figures


def first_error(path):
    """Return the tool's own error message, or else the first error line."""
    with open(path, errors="replace") as handle:
        lines = [line.strip() for line in handle]
    for marker in ("Error: ", "ERROR: "):
        for line in lines:
            if line.startswith(marker) and "TCL interpreter" not in line:
                return line
    for line in lines:
        if "ERROR" in line or "Error" in line:
            return line
    return "no error line in the log"


def read_run(run, top):
    """Return the unit and boundary figures of one run, or a reason for its failure."""
    for step, log in (("flow", "flow.log"), ("timing", "timing.log"), ("boundary", "boundary.log")):
        rc_path = os.path.join(run, f"{step}.rc")
        rc = open(rc_path).read().strip() if os.path.exists(rc_path) else "missing"
        if rc != "0":
            log_path = os.path.join(run, log)
            return f"{step} exit code {rc}: " + (
                first_error(log_path) if os.path.exists(log_path) else "not run")
    stat = os.path.join(run, "reports", "asap7", top, "base", "synth_stat.txt")
    for path in (stat, os.path.join(run, "timing.txt"), os.path.join(run, "boundary.txt")):
        if not os.path.exists(path):
            return f"no report {os.path.basename(path)}"
    figures = read_timing(os.path.join(run, "timing.txt"))
    if isinstance(figures, str):
        return figures
    boundary = read_timing(os.path.join(run, "boundary.txt"))
    if isinstance(boundary, str):
        return "boundary " + boundary
    if boundary["cells"] != figures["cells"]:
        return "boundary report is of another netlist"
    figures["boundary"] = boundary
    figures["macros"] = read_macros(stat, top)
    return figures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--limit", type=int, required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--builds", required=True)
    args = parser.parse_args()

    # Collect one row per unit and build
    failed = 0
    rows = []
    for build in args.builds.split():
        for unit in args.units.split():
            print(f"synth: reading {unit} {build}")
            figures = read_run(os.path.join(args.dir, f"{unit}_{build}"), f"pkd_{unit}")
            if isinstance(figures, str):
                rows.append([unit, build] + ["-"] * 12 + [f"FAIL ({figures})"])
                failed += 1
                continue
            boundary = figures["boundary"]
            status = []
            if figures["cells"] >= args.limit:
                status.append(f"over {args.limit} cells")
            if figures["wns"] < 0:
                status.append(f"slack below 0 at {args.period:.0f} ps")
            if boundary["port_wns"] < 0:
                status.append("boundary slack below 0")
            if boundary["flop_logic"] > 0:
                status.append(f"{boundary['flop_logic']} logic cells before flip-flop driven outputs")
            failed += bool(status)
            macros = " ".join(f"{count}x{name}" for name, count in sorted(figures["macros"].items()))
            rows.append([unit, build, str(figures["cells"]), f"{figures['area']:.0f}",
                         f"{figures['wns']:.0f}", f"{figures['tns']:.0f}", str(figures["depth"]),
                         figures["start"], figures["end"], macros or "none",
                         f"{boundary['port_wns']:.0f}", str(boundary["port_depth"]),
                         boundary["port_start"], boundary["port_end"],
                         "FAIL (" + ", ".join(status) + ")" if status else "pass"])

    # Print the tables and keep a copy beside the runs
    print(f"{'unit':5} {'build':6} {'cells':>7} {'area':>7} {'wns':>6} {'tns':>10} {'depth':>5}  path, macros, status")
    for row in rows:
        unit, build, cells, area, wns, tns, depth = row[:7]
        print(f"{unit:5} {build:6} {cells:>7} {area:>7} {wns:>6} {tns:>10} {depth:>5}  "
              + ", ".join(row[7:10] + row[14:]))
    print(f"{'unit':5} {'build':6} {'boundary wns':>12} {'depth':>5}  worst boundary path")
    for row in rows:
        print(f"{row[0]:5} {row[1]:6} {row[10]:>12} {row[11]:>5}  " + ", ".join(row[12:14]))
    with open(os.path.join(args.dir, "summary.txt"), "w") as handle:
        for row in rows:
            handle.write("\t".join(row) + "\n")
    if failed:
        print(f"synth: {failed} of {len(rows)} runs failed, exceeded {args.limit} cells or missed timing")
        return 1
    print(f"synth: all {len(rows)} runs under {args.limit} cells with unit and boundary slack at or above 0")
    return 0


if __name__ == "__main__":
    sys.exit(main())
