#!/usr/bin/env python3
"""Merge the coverage data of a coverage build and check it against the 90% rule."""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TB_DIR = os.path.join(ROOT, "dv", "tb")
COVER_DIR = os.path.join(ROOT, "dv", "coverage")
THRESHOLD = 90.0
# Arms of if, else and case statements, named as Verilator names them, count as branches. Ternary
# arms are reported beside them and not checked.
BRANCH_POINTS = {("branch", "if"), ("branch", "else"), ("line", "if"), ("line", "else"),
                 ("line", "elsif"), ("line", "case")}
TERNARY_POINTS = {("branch", "cond_then"), ("branch", "cond_else")}
KINDS = ("line", "if", "else", "elsif", "case", "cond_then", "cond_else")
# Steps of a run that end before its simulation writes the coverage data
NO_DATA_STEPS = ("gen", "sim")

# The known-issue rule and the run names are the test runner's
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402


class Failures:
    def __init__(self):
        self.lines = []

    def add(self, text):
        self.lines.append(text)
        print("coverage: FAIL " + text, flush=True)


def relative(path):
    path = os.path.normpath(os.path.join(ROOT, path))
    return os.path.relpath(path, ROOT) if path.startswith(ROOT + os.sep) else None


def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def run_tool(command, failures):
    print("coverage: " + " ".join(os.path.relpath(p, ROOT) if p.startswith(ROOT) else p
                                  for p in command), flush=True)
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode:
        failures.add("%s exited %d: %s" % (command[0], result.returncode,
                                           result.stderr.strip()[-400:]))
        return False
    return True


def read_runs(folder, configs, failures):
    """Data files that the runs of the build must have left."""
    path = os.path.join(folder, "runs.tsv")
    files, runs = [], []
    with open(path) as handle:
        header = handle.readline().rstrip("\n").split("\t")
        if header != ["run", "build", "status", "data"]:
            failures.add(f"{path}: unknown header {header}")
            return files, runs
        for number, line in enumerate(handle, 2):
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 4:
                failures.add(f"{path}:{number}: unreadable line")
                continue
            run, build, status, data = fields
            runs.append((run, build, status))
            data = os.path.join(folder, data)
            if os.path.exists(data):
                files.append(data)
            elif status == "KNOWN" and (run, build) in configs and \
                    run_tests.known_failure(configs[(run, build)], build)[0] in NO_DATA_STEPS:
                # A known failure of the generator or the simulation stops before the data file
                # is written, so its run is named and left out of the figures
                print(f"coverage: {run} [{build}] failed as its known issue lists and left no "
                      f"data, so it is not counted", flush=True)
            else:
                failures.add(f"coverage file of {run} [{build}] is missing ({status})")
    return files, runs


def all_runs():
    """Configuration of every simulation run of a full test command, to tell a subset from the
    whole suite."""
    expected = {}
    for name in sorted(os.listdir(TB_DIR)):
        if not os.path.exists(os.path.join(TB_DIR, name, "test.cfg")):
            continue
        cfg = run_tests.read_cfg(name)
        if "script" in cfg:
            continue
        for build in cfg["builds"].split():
            for case in cfg.get("cases", "").split() or [None]:
                expected[(run_tests.run_name(name, case), build)] = cfg
    return expected


def read_points(path, failures):
    """Points of a data file written by verilator_coverage, as (fields, count)."""
    points = []
    pattern = re.compile(r"C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage-3"):
                continue
            match = pattern.match(line)
            if not match:
                failures.add(f"{path}:{number}: unreadable line")
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_info(path, failures):
    """Line counts of the RTL files from the lcov file of verilator_coverage --write-info."""
    lines = {}
    current = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.startswith("SF:"):
                current = relative(line[3:])
                if current is not None and unit_of(current) is not None:
                    lines.setdefault(current, {})
                else:
                    current = None
            elif line.startswith("DA:"):
                match = re.fullmatch(r"DA:(\d+),(\d+)", line)
                if not match:
                    failures.add(f"{path}:{number}: unreadable line")
                elif current is not None:
                    key = int(match.group(1))
                    lines[current][key] = max(lines[current].get(key, 0), int(match.group(2)))
            elif line == "end_of_record":
                current = None
            elif not re.fullmatch(r"(TN:.*|BRDA:\d+,\d+,[\w\[\]]*,\d+|BRF:\d+|BRH:\d+|"
                                  r"LF:\d+|LH:\d+|FN:.*|FNDA:.*|FNF:\d+|FNH:\d+)", line):
                failures.add(f"{path}:{number}: unreadable line")
    return lines


def read_table(path, fields, failures):
    """Lines of a '|'-separated list, with comments and blank lines skipped."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) not in fields or not all(parts):
                failures.add(f"{path}:{number}: expected {' or '.join(map(str, fields))} "
                             "fields separated by '|', each with text")
                continue
            rows.append((number, parts))
    return rows


def plan_points(path, failures):
    """Cover point names listed in the Coverage section of the verification document."""
    with open(path) as handle:
        text = handle.read()
    match = re.search(r"\nCover points\n~+\n(.*?)(\n\S[^\n]*\n[-~=]+\n|\Z)", text, re.S)
    if not match:
        failures.add(f"{path}: no 'Cover points' section")
        return []
    names = []
    for row in re.findall(r"^   \* - (.*)$", match.group(1), re.M):
        names += re.findall(r"``([\w.\[\]]+)``", row)
    if not names:
        failures.add(f"{path}: the 'Cover points' section names no cover point")
    return names


def natural(name):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", name)]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", default=os.path.join(ROOT, "build", "coverage"),
                        help="coverage folder of the build (runs.tsv and data/)")
    args = parser.parse_args()
    failures = Failures()
    folder = os.path.abspath(args.dir)
    exclusions_path = os.path.join(COVER_DIR, "exclusions")
    misses_path = os.path.join(COVER_DIR, "known_misses")
    plan_path = os.path.join(ROOT, "doc", "verification.rst")

    # Check that every run left its data
    expected = all_runs()
    files, runs = read_runs(folder, expected, failures)
    taken = {(run, build) for run, build, _ in runs}
    left_out = sorted(set(expected) - taken)
    source = "the whole suite" if not left_out else "a subset"
    print(f"coverage: {len(runs)} runs of {source}, {len(files)} data files", flush=True)
    if not files:
        failures.add("no coverage data")
        return report_end(failures)

    # Read every data file, because verilator_coverage passes over lines it cannot read
    for path in files:
        read_points(path, failures)

    # Merge the runs and write the line counts
    merged = os.path.join(folder, "merged.dat")
    info = os.path.join(folder, "merged.info")
    if not run_tool(["verilator_coverage", "--write", merged] + files, failures):
        return report_end(failures)
    if not run_tool(["verilator_coverage", "--write-info", info, merged], failures):
        return report_end(failures)
    run_tool(["verilator_coverage", "--annotate", os.path.join(folder, "annotate"),
              "--annotate-points", merged], failures)
    lines = read_info(info, failures)
    points = read_points(merged, failures)

    # Sum the branch points of each source position over instances and runs
    branches = {}
    ternaries = {}
    covers = {}
    for fields, count in points:
        path = relative(fields.get("f", ""))
        if path is None:
            continue
        kind, comment = fields.get("t"), fields.get("o", "")
        if unit_of(path) is not None:
            key = (path, int(fields["l"]), fields.get("n", ""), comment)
            if (kind, comment) in BRANCH_POINTS:
                branches[key] = branches.get(key, 0) + count
            elif (kind, comment) in TERNARY_POINTS:
                ternaries[key] = ternaries.get(key, 0) + count
            elif (kind, comment) != ("line", "block"):
                failures.add(f"{path}:{fields.get('l')}: unknown point {kind} '{comment}'")
        elif path.startswith("dv/coverage" + os.sep):
            if kind == "user":
                covers[comment] = covers.get(comment, 0) + count
            elif kind == "covergroup":
                covers[fields["h"]] = covers.get(fields["h"], 0) + count

    # Drop the excluded lines and branch points
    excluded_lines, excluded_branches = 0, 0
    for number, (position, kind, text, reason) in read_table(exclusions_path, (4,), failures):
        where = f"{exclusions_path}:{number}"
        match = re.fullmatch(r"(rtl/[\w/.]+):(\d+)(?:-(\d+))?", position)
        if not match or kind not in KINDS + ("all",) or (match.group(3) and kind != "all"):
            failures.add(f"{where}: expected rtl/<file>:<line> and one of {', '.join(KINDS)}, "
                         "or rtl/<file>:<first>-<last> and all")
            continue
        path, first = match.group(1), int(match.group(2))
        last = int(match.group(3) or first)
        try:
            with open(os.path.join(ROOT, path)) as handle:
                source_lines = handle.read().split("\n")
        except OSError:
            failures.add(f"{where}: no file {path}")
            continue
        if last < first or last > len(source_lines) or text not in source_lines[first - 1]:
            failures.add(f"{where}: stale, line {first} of {path} no longer holds '{text}'")
            continue
        if path not in lines:
            if left_out:
                print(f"coverage: {where}: {path} is in no run of this subset", flush=True)
            else:
                failures.add(f"{where}: stale, {path} is in no run")
            continue
        found = 0
        if kind in ("line", "all"):
            for line in range(first, last + 1):
                if line in lines.get(path, {}):
                    del lines[path][line]
                    excluded_lines += 1
                    found += 1
        for table in (branches, ternaries):
            keys = [key for key in table if key[0] == path and first <= key[1] <= last and
                    kind in ("all", key[3])]
            for key in keys:
                del table[key]
            excluded_branches += len(keys)
            found += len(keys)
        if not found:
            failures.add(f"{where}: stale, no '{kind}' point at {position}")

    # Sum the figures of each unit
    units = {}
    for path, counts in lines.items():
        entry = units.setdefault(unit_of(path), [0] * 6)
        entry[0] += sum(1 for count in counts.values() if count)
        entry[1] += len(counts)
    for offset, table in ((2, branches), (4, ternaries)):
        for (path, _, _, _), count in table.items():
            entry = units.setdefault(unit_of(path), [0] * 6)
            entry[offset] += 1 if count else 0
            entry[offset + 1] += 1

    # Compare the units under the threshold with the known misses
    misses = {}
    miss_covers = {}
    for number, parts in read_table(misses_path, (3, 4), failures):
        where = f"{misses_path}:{number}"
        if parts[0] == "cover" and len(parts) == 3:
            miss_covers[parts[1]] = where
        elif len(parts) == 4 and parts[1] in ("lines", "branches") and \
                re.fullmatch(r"\d+(\.\d)?%", parts[2]):
            misses[(parts[0], parts[1])] = (float(parts[2][:-1]), where)
        else:
            failures.add(f"{where}: expected 'unit | lines or branches | NN.N% | reason' or "
                         "'cover | name | reason'")

    report = [f"Coverage of {len(runs)} runs ({source}), threshold {THRESHOLD:.0f}% per unit",
              f"{excluded_lines} lines and {excluded_branches} branch and ternary points excluded", "",
              f"{'unit':8} {'lines':>18} {'branches':>18} {'ternary arms':>18}"]
    total = [0] * 6
    for unit in sorted(units):
        hit_lines, all_lines, hit_branches, all_branches, hit_arms, all_arms = units[unit]
        total = [a + b for a, b in zip(total, units[unit])]
        figures = {"lines": percent(hit_lines, all_lines),
                   "branches": percent(hit_branches, all_branches)}
        report.append(f"{unit:8} {figures['lines']:6.1f}% {hit_lines:5}/{all_lines:<5} "
                      f"{figures['branches']:6.1f}% {hit_branches:5}/{all_branches:<5} "
                      f"{percent(hit_arms, all_arms):6.1f}% {hit_arms:5}/{all_arms:<5}")
        for measure, figure in figures.items():
            listed = misses.pop((unit, measure), None)
            if figure < THRESHOLD and listed is None:
                failures.add(f"unit {unit}: {measure} {figure:.1f}% is below {THRESHOLD:.0f}% "
                             "and not a known miss")
            elif listed is not None and figure >= THRESHOLD:
                failures.add(f"{listed[1]}: stale, unit {unit} {measure} now {figure:.1f}%")
            elif listed is not None and figure < listed[0] - 0.05:
                failures.add(f"{listed[1]}: unit {unit} {measure} fell to {figure:.1f}% "
                             f"from the listed {listed[0]:.1f}%")
            elif listed is not None:
                report.append(f"         known miss: {measure} {figure:.1f}% ({listed[1]})")
    report.append(f"{'total':8} {percent(total[0], total[1]):6.1f}% {total[0]:5}/{total[1]:<5} "
                  f"{percent(total[2], total[3]):6.1f}% {total[2]:5}/{total[3]:<5} "
                  f"{percent(total[4], total[5]):6.1f}% {total[4]:5}/{total[5]:<5}")
    for (unit, measure), (_, where) in misses.items():
        failures.add(f"{where}: stale, no {measure} figure of unit {unit}")

    # Match the cover points with the plan
    planned = plan_points(plan_path, failures)
    report += ["", "Cover points (hits over all runs)"]
    for name in planned:
        if any(point == name or point.startswith(name + ".") for point in covers):
            continue
        if left_out:
            report.append(f"  {name:48} {'none':>10}  in no run of this subset")
        else:
            failures.add(f"plan cover point {name} is in no coverage data")
    for point in sorted(covers, key=natural):
        owner = [name for name in planned if point == name or point.startswith(name + ".")]
        if not owner:
            failures.add(f"cover point {point} is not in the plan")
        listed = [name for name in miss_covers if point == name or point.startswith(name + ".")]
        note = ""
        if covers[point] == 0 and not listed:
            failures.add(f"cover point {point} is hit by no run and not a known miss")
        elif covers[point] == 0:
            note = "  known miss"
        report.append(f"  {point:48} {covers[point]:10}{note}")
    for name, where in miss_covers.items():
        matched = [point for point in covers if point == name or point.startswith(name + ".")]
        if not matched and not left_out:
            failures.add(f"{where}: no cover point {name}")
        elif all(covers[point] for point in matched):
            failures.add(f"{where}: stale, every point of {name} is hit")

    # Keep the holes for the engineer who closes them
    holes = os.path.join(folder, "holes.txt")
    with open(holes, "w") as handle:
        for path in sorted(lines):
            for line in sorted(lines[path]):
                if not lines[path][line]:
                    handle.write(f"{path}:{line} line\n")
        for table in (branches, ternaries):
            for (path, line, column, kind), count in sorted(table.items()):
                if not count:
                    handle.write(f"{path}:{line} {kind} (column {column})\n")

    report += ["", f"Holes in {os.path.relpath(holes, ROOT)}, annotated sources in "
               f"{os.path.relpath(os.path.join(folder, 'annotate'), ROOT)}"]
    if left_out:
        report.append("Runs left out: " + ", ".join(f"{run} [{build}]" for run, build in left_out))
    with open(os.path.join(folder, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report), flush=True)
    return report_end(failures)


def report_end(failures):
    if failures.lines:
        print(f"coverage: {len(failures.lines)} failures")
        return 1
    print("coverage: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
