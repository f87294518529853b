#!/usr/bin/env python3
"""Planted RTL faults, each run on a copy of the tree against the test that must catch it."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ("id", "unit", "kind", "file", "line", "check", "build", "old", "new", "note")
# A mutant run that takes longer than this is stopped and counts as no kill
WALL_LIMIT = 900
NO_KILL = ("verilator exited", "time-out")
TEST_LOG_LINES = 200

# The result lines and the known-issue rule are the test runner's
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402


def read_table():
    rows = {}
    with open(TABLE) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                if tuple(fields) != COLUMNS:
                    raise ValueError(f"{TABLE}:{number}: header is not {COLUMNS}")
                continue
            if len(fields) != len(COLUMNS):
                raise ValueError(f"{TABLE}:{number}: {len(fields)} fields, {len(COLUMNS)} needed")
            row = dict(zip(COLUMNS, fields))
            if row["id"] in rows:
                raise ValueError(f"{TABLE}:{number}: mutant {row['id']} listed twice")
            if row["kind"] not in ("control", "data"):
                raise ValueError(f"{TABLE}:{number}: kind must be control or data")
            if row["note"].startswith("waived:") and not row["note"][len("waived:"):].strip():
                raise ValueError(f"{TABLE}:{number}: a waiver needs its reason in the note")
            rows[row["id"]] = row
    return rows


def run(command, cwd, log, env=None, limit=WALL_LIMIT):
    """Run a command in a process group of its own, and stop the whole group at the limit."""
    log.write("$ " + " ".join(command) + "\n")
    log.flush()
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, env=env, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        log.write(output)
        return None, output
    log.write(output)
    return process.returncode, output


def copy_tree(dest):
    skip = shutil.ignore_patterns("build", "__pycache__", "*.pyc")
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(dest, folder), ignore=skip)


def plant(row, dest):
    """Replace the old line by the new one in the copy, keeping its indentation."""
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        hits = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(hits) != 1:
            return f"old text found {len(hits)} times in {row['file']}, once needed"
        number = hits[0]
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return None


def run_names(test):
    """Names of a test's runs, one for each of its cases."""
    cases = run_tests.read_cfg(test).get("cases", "").split() or [None]
    return [run_tests.run_name(test, case) for case in cases]


def test_result(output, test, build):
    """Status and reason of a test over all its cases, the first run that did not pass deciding."""
    results = [run_tests.result_of(output, name, build) for name in run_names(test)]
    if any(result is None for result in results):
        return None
    return next((result for result in results if result[0] != "PASS"), results[0])


def test_outcome(row, output):
    """Killed when the test fails for a reason other than its build or a wall-clock time-out.

    A known issue's test fails on the unchanged tree, so its runs judge no mutant, whether they
    fail as listed, fail otherwise or pass."""
    result = test_result(output, row["check"], row["build"])
    if result is None:
        return "error", "no result line from the test runner"
    status, reason = result
    if status == "KNOWN" or reason == run_tests.NOW_PASSES or "known_issue" in \
            run_tests.read_cfg(row["check"]):
        return "error", "test is a known issue and cannot judge a mutant"
    if status == "PASS":
        return "survived", "test passed"
    if reason.startswith(NO_KILL):
        return "survived", f"no kill ({reason})"
    return "killed", reason


def keep_test_log(row, dest, log):
    """Copy the test's own logs into the mutant log, because the copy is removed after the run."""
    for name in run_names(row["check"]):
        path = os.path.join(dest, "build", "test", f"{name}_{row['build']}", "run.log")
        if not os.path.exists(path):
            log.write(f"no test log at {os.path.relpath(path, dest)}\n")
            continue
        with open(path, errors="replace") as handle:
            lines = handle.readlines()
        log.write(f"--- last {min(len(lines), TEST_LOG_LINES)} lines of "
                  f"{os.path.relpath(path, dest)}\n")
        log.writelines(lines[-TEST_LOG_LINES:])
        log.write("---\n")


def eqy_outcome(row, dest, log):
    """Prove the mutated copy equivalent to the original with the row's own eqy script."""
    script = os.path.join(ROOT, "dv", "mutants", row["id"] + ".eqy")
    if not os.path.exists(script):
        return "error", f"eqy script {os.path.relpath(script, ROOT)} missing"
    with open(script) as handle:
        text = handle.read().replace("@GOLD@", ROOT).replace("@GATE@", dest)
    config = os.path.join(dest, "mutant.eqy")
    with open(config, "w") as handle:
        handle.write(text)
    code, output = run(["eqy", "-f", "-d", os.path.join(dest, "eqy"), config], dest, log)
    if code is None:
        return "survived", "eqy stopped at the wall-clock limit"
    if code == 0 and "DONE (PASS, rc=0)" in output:
        return "proved", "eqy proved the designs equivalent"
    return "survived", f"eqy exited {code} without a proof"


def run_mutant(row, out):
    os.makedirs(out, exist_ok=True)
    begin = time.time()
    dest = tempfile.mkdtemp(prefix=f"pkd_mutant_{row['id']}_")
    log_path = os.path.join(out, f"{row['id']}.log")
    try:
        with open(log_path, "w") as log:
            print(f"mutant {row['id']}: planting in {row['file']}:{row['line']}", flush=True)
            copy_tree(dest)
            problem = plant(row, dest)
            if problem:
                fate, reason = "error", problem
            elif row["check"] == "eqy":
                fate, reason = eqy_outcome(row, dest, log)
            else:
                env = dict(os.environ, PKD_BUILD_DIR=os.path.join(dest, "build"))
                command = [sys.executable, "dv/run_tests.py", row["check"], "--builds",
                           row["build"], "-j", "1"]
                code, output = run(command, dest, log, env=env)
                keep_test_log(row, dest, log)
                if code is None:
                    fate, reason = "survived", "no kill (wall-clock limit)"
                else:
                    fate, reason = test_outcome(row, output)
            if fate == "survived" and row["note"].startswith("waived:"):
                fate = "waived"
            log.write(f"{fate}: {reason}\n")
    finally:
        shutil.rmtree(dest, ignore_errors=True)
    line = f"{row['id']}\t{fate}\t{time.time() - begin:.0f}\t{reason}"
    with open(os.path.join(out, f"{row['id']}.result"), "w") as handle:
        handle.write(line + "\n")
    print(f"mutant {row['id']}: {fate} in {time.time() - begin:.0f} s ({reason})", flush=True)
    return 0


def run_base(test, build, out):
    """Run a test on the unchanged tree, because a mutant counts only against a passing test."""
    os.makedirs(out, exist_ok=True)
    name = f"base_{test}_{build}"
    env = dict(os.environ, PKD_BUILD_DIR=os.path.abspath(os.path.join(out, name)))
    print(f"baseline {test} [{build}]: running", flush=True)
    with open(os.path.join(out, name + ".log"), "w") as log:
        code, output = run([sys.executable, "dv/run_tests.py", test, "--builds", build, "-j",
                            "1"], ROOT, log, env=env)
    result = test_result(output, test, build)
    passed = code == 0 and result is not None and result[0] == "PASS"
    with open(os.path.join(out, name + ".result"), "w") as handle:
        handle.write("pass\n" if passed else "fail\n")
    print(f"baseline {test} [{build}]: {'pass' if passed else 'FAIL'}", flush=True)
    return 0


def tally(rows, out):
    counts = {"killed": 0, "survived": 0, "proved": 0, "waived": 0, "error": 0}
    failures = []
    for test, build in sorted({(r["check"], r["build"]) for r in rows.values()
                               if r["check"] != "eqy"}):
        path = os.path.join(out, f"base_{test}_{build}.result")
        if not os.path.exists(path) or open(path).read().strip() != "pass":
            failures.append(f"baseline {test} [{build}] did not pass")
    for ident, row in rows.items():
        path = os.path.join(out, f"{ident}.result")
        if not os.path.exists(path):
            counts["error"] += 1
            failures.append(f"mutant {ident} has no result")
            continue
        _, fate, seconds, reason = open(path).read().rstrip("\n").split("\t", 3)
        counts[fate] += 1
        print(f"{ident}\t{row['unit']}\t{row['kind']}\t{row['check']}\t{fate}\t{seconds} s\t{reason}")
        if fate in ("survived", "error"):
            failures.append(f"mutant {ident} {fate}: {reason}")
    kinds = {kind: sum(1 for r in rows.values() if r["kind"] == kind) for kind in ("control", "data")}
    print(f"{len(rows)} mutants ({kinds['control']} control, {kinds['data']} data): "
          f"{counts['killed']} killed, {counts['survived']} survived, {counts['proved']} proved "
          f"equivalent, {counts['waived']} waived, {counts['error']} errors")
    if sum(1 for r in rows.values() if r["note"].startswith("waived:")) > 2:
        failures.append("more than 2 mutants waived")
    for failure in failures:
        print("FAIL " + failure)
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=("list", "bases", "run", "base", "tally"))
    parser.add_argument("args", nargs="*", help="mutant id for run, test and build for base")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    options = parser.parse_args()
    rows = read_table()
    if options.action == "list":
        print(" ".join(rows))
        return 0
    if options.action == "bases":
        print(" ".join(sorted({f"{r['check']}+{r['build']}" for r in rows.values()
                               if r["check"] != "eqy"})))
        return 0
    if options.action == "run":
        return run_mutant(rows[options.args[0]], options.out)
    if options.action == "base":
        return run_base(options.args[0], options.args[1], options.out)
    return tally(rows, options.out)


if __name__ == "__main__":
    sys.exit(main())
