#!/usr/bin/env python3
"""Tabulate the cells of one unit by module and by kind from the statistics of syn/breakdown.tcl."""

import argparse
import json
import os
import re
import sys

STAGES = ("flops", "arith", "mux", "other")
BASE = re.compile(r"pkd_[a-z0-9_]+")


def base_name(module):
    """Return the source module name of a derived module."""
    match = BASE.search(module)
    return match.group(0) if match else module.lstrip("\\")


def read_stage(path):
    """Return {module: {cell type: count}} of one statistics file."""
    with open(path) as handle:
        modules = json.load(handle)["modules"]
    return {name.lstrip("\\"): stats["num_cells_by_type"] for name, stats in modules.items()}


def own_counts(stages, module):
    """Return the own cells of a module by kind."""
    names = set(stages["other"])
    leaf = {}
    for stage in STAGES:
        types = stages[stage][module]
        leaf[stage] = sum(count for kind, count in types.items()
                          if kind.lstrip("\\") not in names and not re.match(r"\$(?!_)", kind))
    final = stages["other"][module]
    macros = sum(count for kind, count in final.items() if kind.startswith("fake"))
    flops = sum(count for kind, count in final.items() if "DFF" in kind or kind.startswith("DLL")
                or kind.startswith("DHL"))
    return {
        "flops": flops,
        "arith": leaf["arith"] - leaf["flops"],
        "mux": leaf["mux"] - leaf["arith"] + leaf["flops"] - flops - macros,
        "other": leaf["other"] - leaf["mux"],
        "macros": macros,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--top", required=True)
    args = parser.parse_args()

    # Read the four statistics files
    stages = {}
    for stage in STAGES:
        path = os.path.join(args.dir, f"{stage}.json")
        if not os.path.exists(path):
            print(f"breakdown: FAIL, no statistics {path}")
            return 1
        stages[stage] = read_stage(path)
    if args.top not in stages["other"]:
        print(f"breakdown: FAIL, no module {args.top} in the statistics")
        return 1

    # Walk the hierarchy and add the own cells of every instance to its row
    # A RAM wrapper is charged to the module that instantiates it.
    rows = {}

    def walk(module, count, label):
        row = rows.setdefault(label, {"instances": 0, "flops": 0, "arith": 0, "mux": 0, "other": 0,
                                      "macros": 0})
        row["instances"] += count if base_name(module) == label.split()[0] else 0
        for kind, cells in own_counts(stages, module).items():
            row[kind] += cells * count
        for child, number in stages["other"][module].items():
            child = child.lstrip("\\")
            if child in stages["other"]:
                name = base_name(child)
                if name.startswith("pkd_ram"):
                    name = label if label.startswith("pkd_ram") else f"{name} in {label}"
                walk(child, count * number, name)

    walk(args.top, 1, base_name(args.top))

    # Print the rows by size with the unit total
    kinds = ("flops", "arith", "mux", "other", "macros")
    total = {kind: sum(row[kind] for row in rows.values()) for kind in kinds}
    lines = [f"{'module':40} {'inst':>5} {'cells':>7} {'flops':>7} {'arith':>7} {'mux':>7} {'other':>7} "
             f"{'macros':>6}"]
    for label, row in sorted(rows.items(), key=lambda item: -sum(item[1][kind] for kind in kinds)):
        lines.append(f"{label:40} {row['instances']:>5} {sum(row[kind] for kind in kinds):>7} "
                     + " ".join(f"{row[kind]:>7}" for kind in kinds[:4]) + f" {row['macros']:>6}")
    lines.append(f"{'total':40} {'':>5} {sum(total.values()):>7} "
                 + " ".join(f"{total[kind]:>7}" for kind in kinds[:4]) + f" {total['macros']:>6}")
    with open(os.path.join(args.dir, "breakdown.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"breakdown: {args.top} has {sum(total.values())} cells")
    return 0


if __name__ == "__main__":
    sys.exit(main())
