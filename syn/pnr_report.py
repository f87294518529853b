#!/usr/bin/env python3
"""Tabulate the layout runs and check each for routing, router DRC and slack at both corners."""

import argparse
import json
import math
import os
import re
import sys

CORNERS = ("WC", "BC")
CORNER_KEYS = tuple(f"{check}_{corner}" for corner in CORNERS for check in ("setup", "hold")) + ("unrouted",)
LATENCY_KEYS = tuple(f"latency_{kind}_{corner}" for corner in CORNERS for kind in ("min", "ref", "max"))
REPORT_KEYS = CORNER_KEYS + LATENCY_KEYS + ("reference",)
RUN_KEYS = ("unit", "top", "size")
PHYSICAL = ("fill", "tap", "endcap", "antenna")
STAT_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")


def read_pairs(path, keys):
    """Return the key and value lines of a report, or a reason why it cannot be used."""
    pairs = {}
    with open(path) as handle:
        for line in handle:
            key, _, value = line.strip().partition(" ")
            if key not in keys or not value or key in pairs:
                return f"unparsed line '{line.strip()}' in {os.path.basename(path)}"
            pairs[key] = value
    missing = [key for key in keys if key not in pairs]
    if missing:
        return f"{os.path.basename(path)} lacks " + ", ".join(missing)
    return pairs


def read_metric(metrics, key, path):
    """Return one number of a flow metrics file, or raise with the missing name."""
    if key not in metrics or not isinstance(metrics[key], (int, float)):
        raise LookupError(f"{os.path.basename(path)} lacks {key}")
    return metrics[key]


def read_run(run):
    """Return the figures of one layout run, or a reason why it failed."""
    path = os.path.join(run, "run.txt")
    if not os.path.exists(path):
        return "not run"
    info = read_pairs(path, RUN_KEYS)
    if isinstance(info, str):
        return info
    rc_path = os.path.join(run, "flow.rc")
    rc = open(rc_path).read().strip() if os.path.exists(rc_path) else "missing"
    if rc != "0":
        return f"flow exit code {rc}"
    top = info["top"]
    logs = os.path.join(run, "logs", "asap7", top, "base")
    corners = os.path.join(run, "reports", "asap7", top, "base", "6_pkd_corners.rpt")
    route = os.path.join(logs, "5_2_route.json")
    final = os.path.join(logs, "6_report.json")
    for path in (corners, route, final):
        if not os.path.exists(path):
            return f"no report {os.path.basename(path)}"
    figures = read_pairs(corners, REPORT_KEYS)
    if isinstance(figures, str):
        return figures
    try:
        for key in CORNER_KEYS + LATENCY_KEYS:
            figures[key] = float(figures[key])
            # A slack of nan or inf compares as met, so only a finite number is read
            if not math.isfinite(figures[key]):
                raise ValueError(key)
        route_metrics = json.load(open(route))
        final_metrics = json.load(open(final))
        figures["drc"] = read_metric(route_metrics, "detailedroute__route__drc_errors", route)
        # Count the cells by class, because the total leaves out some physical classes (fill)
        read_metric(final_metrics, "finish__design__instance__count", final)
        cells = 0
        for key, value in final_metrics.items():
            kind = key.rpartition("class:")[2]
            if key.startswith("finish__design__instance__count__class:") and not kind.startswith(PHYSICAL):
                cells += int(value)
        if not any(key.startswith("finish__design__instance__count__class:") for key in final_metrics):
            raise LookupError(f"{os.path.basename(final)} lacks the cell counts by class")
        figures["cells"] = cells
        figures["area"] = read_metric(final_metrics, "finish__design__instance__area", final)
        figures["util"] = read_metric(final_metrics, "finish__design__instance__utilization", final)
    except ValueError:
        return "malformed number or file in a report"
    except LookupError as error:
        return str(error)
    figures.update(info)
    return figures


def read_synth(run):
    """Return the synthesized cell count of one run, or a reason why it cannot be read."""
    path = os.path.join(run, "synth_run.txt")
    if not os.path.exists(path):
        return "not synthesized"
    info = read_pairs(path, RUN_KEYS)
    if isinstance(info, str):
        return info
    rc_path = os.path.join(run, "synth.rc")
    rc = open(rc_path).read().strip() if os.path.exists(rc_path) else "missing"
    if rc != "0":
        return f"synthesis exit code {rc}"
    stat = os.path.join(run, "reports", "asap7", info["top"], "base", "synth_stat.txt")
    if not os.path.exists(stat):
        return "no report synth_stat.txt"

    # Take the cell line of the top module only
    inside = False
    cells = None
    with open(stat) as handle:
        for line in handle:
            if line.startswith("=== "):
                inside = line.strip() == f"=== {info['top']} ==="
            elif inside and STAT_CELLS.match(line):
                cells = int(STAT_CELLS.match(line).group(1))
    if cells is None:
        return f"no cell count of {info['top']} in synth_stat.txt"
    info["cells"] = cells
    return info


def synth_table(args):
    """Tabulate the synthesized cells of every run against the limit."""
    failed = 0
    rows = []
    covered = set()
    for name in args.runs.split():
        print(f"pnr: reading the synthesis of {name}")
        info = read_synth(os.path.join(args.dir, name))
        if isinstance(info, str):
            rows.append([name, "-", "-", "-", f"FAIL ({info})"])
            failed += 1
            continue
        covered.add(info["unit"])
        over = info["cells"] >= args.limit
        failed += over
        rows.append([name, info["unit"], f"{info['top']} {info['size']}", str(info["cells"]),
                     f"FAIL (over {args.limit} cells)" if over else "pass"])
    head = ["run", "unit", "size", "cells", "status"]
    widths = [max(len(row[column]) for row in rows + [head]) for column in range(len(head))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in [head] + rows]
    print("\n".join(lines))
    os.makedirs(args.dir, exist_ok=True)
    with open(os.path.join(args.dir, "synth_summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return failed, covered


def check_lists(args):
    """Return the defined runs that the run list leaves out."""
    runs = args.runs.split()
    return [name for name in args.defined.split() if name not in runs]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--limit", type=int, required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--units", required=True)
    parser.add_argument("--defined", default="", help="every run that has a rule")
    parser.add_argument("--synth", action="store_true", help="read the synthesis step only")
    args = parser.parse_args()

    # Every defined run must be in the list, so none is left out of the check
    left_out = check_lists(args)
    if left_out:
        print("pnr: runs defined but not listed: " + ", ".join(left_out))

    # Synthesized cells only
    if args.synth:
        failed, covered = synth_table(args)
        failed += bool(left_out)
        missing = [unit for unit in args.units.split() if unit not in covered]
        if missing:
            print("pnr: no synthesized run of " + ", ".join(missing))
            failed += 1
        if failed:
            print(f"pnr: {failed} synthesis checks failed")
            return 1
        print(f"pnr: all {len(args.runs.split())} runs synthesized under {args.limit} cells")
        return 0

    # Check every run in order
    failed = bool(left_out)
    rows = []
    covered = set()
    for name in args.runs.split():
        print(f"pnr: reading {name}")
        figures = read_run(os.path.join(args.dir, name))
        if isinstance(figures, str):
            rows.append([name] + ["-"] * 13 + [f"FAIL ({figures})"])
            failed += 1
            continue
        covered.add(figures["unit"])
        status = []
        if figures["cells"] >= args.limit:
            status.append(f"over {args.limit} cells")
        if figures["unrouted"] > 0:
            status.append(f"{figures['unrouted']:.0f} unrouted nets")
        if figures["drc"] > 0:
            status.append(f"{figures['drc']} DRC violations")
        for key in CORNER_KEYS[:-1]:
            if figures[key] < 0:
                status.append(f"{key.replace('_', ' ')} slack below 0")
        failed += bool(status)
        rows.append([name, figures["unit"], f"{figures['top']} {figures['size']}", str(figures["cells"]),
                     f"{figures['area']:.0f}", f"{100 * figures['util']:.1f}"]
                    + [f"{figures[key]:.0f}" for key in CORNER_KEYS[:-1]]
                    + ["/".join(f"{figures[f'latency_{kind}_{corner}']:.0f}" for kind in ("min", "ref", "max"))
                       for corner in CORNERS]
                    + [str(figures["drc"]), f"{figures['unrouted']:.0f}",
                       "FAIL (" + ", ".join(status) + ")" if status else "pass"])

    # Print one table and keep a copy beside the runs
    # Give the clock latency as minimum, reference flip-flop and maximum over the register clock pins
    head = ["run", "unit", "size", "cells", "area", "util%", "setup WC", "hold WC", "setup BC", "hold BC",
            "clock WC", "clock BC", "DRC", "unrouted", "status"]
    widths = [max(len(row[column]) for row in rows + [head]) for column in range(len(head))]
    lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in [head] + rows]
    print("\n".join(lines))
    os.makedirs(args.dir, exist_ok=True)
    with open(os.path.join(args.dir, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # Every unit needs at least one passing or failing run
    missing = [unit for unit in args.units.split() if unit not in covered]
    if missing:
        print("pnr: no finished layout of " + ", ".join(missing))
        failed += 1
    if failed:
        print(f"pnr: {failed} checks failed")
        return 1
    print(f"pnr: all {len(rows)} runs routed, no DRC, no negative slack at {' or '.join(CORNERS)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
