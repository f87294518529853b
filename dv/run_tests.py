#!/usr/bin/env python3
"""Build and run the self-checking tests under dv/tb."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TB_DIR = os.path.join(ROOT, "dv", "tb")
BUILD_LANES = {"small": 1, "large": 4}
# A separate build folder lets several test runs share one checkout
BUILD_ROOT = os.environ.get("PKD_BUILD_DIR", os.path.join(ROOT, "build"))
KNOWN_KEYS = {"top", "builds", "rtl", "filelist", "tb", "checkers", "seed",
              "timeout", "known_issue", "post", "plusargs", "defines", "script"}


def read_cfg(name):
    path = os.path.join(TB_DIR, name, "test.cfg")
    cfg = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            if "=" not in line:
                raise ValueError(f"{path}:{number}: no '=' in line")
            key, value = (part.strip() for part in line.split("=", 1))
            if key not in KNOWN_KEYS:
                raise ValueError(f"{path}:{number}: unknown key '{key}'")
            cfg[key] = value
    # A script test runs one Python check and builds no simulation
    needed = ("builds", "script") if "script" in cfg else ("top", "builds", "tb")
    for key in needed:
        if key not in cfg:
            raise ValueError(f"{path}: missing key '{key}'")
    for build in cfg["builds"].split():
        if build not in BUILD_LANES:
            raise ValueError(f"{path}: unknown build '{build}'")
    return cfg


def filelist_sources(path):
    sources = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line and not line.startswith("+") and not line.startswith("-"):
                sources.append(line)
    return sources


def run_step(command, cwd, log, timeout):
    log.write("$ " + " ".join(command) + "\n")
    log.flush()
    result = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True,
                            timeout=timeout)
    log.write(result.stdout)
    return result.returncode, result.stdout


def run_one(name, build, cfg, jobs):
    lanes = BUILD_LANES[build]
    seed = cfg.get("seed", "1")
    timeout = int(cfg.get("timeout", "600"))
    test_dir = os.path.join(TB_DIR, name)
    out = os.path.join(BUILD_ROOT, "test", f"{name}_{build}")
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    start = time.time()
    with open(os.path.join(out, "run.log"), "w") as log:
        try:
            gen = os.path.join(test_dir, "gen.py")
            if os.path.exists(gen):
                code, _ = run_step([sys.executable, gen, "--out", out,
                                    "--lanes", str(lanes), "--seed", seed],
                                   test_dir, log, timeout)
                if code:
                    return "FAIL", "generator exited %d" % code, start
            if "script" in cfg:
                code, text = run_step([sys.executable,
                                       os.path.join(test_dir, cfg["script"]),
                                       "--out", out, "--lanes", str(lanes),
                                       "--seed", seed], test_dir, log, timeout)
                if code or "TEST FAILED" in text or "TEST PASSED" not in text:
                    return "FAIL", "script check failed", start
                return "PASS", "", start
            sources = []
            if "filelist" in cfg:
                sources += [os.path.join(ROOT, s)
                            for s in filelist_sources(cfg["filelist"])]
            sources += [os.path.join(ROOT, s) for s in cfg.get("rtl", "").split()]
            sources += [os.path.join(ROOT, s)
                        for s in cfg.get("checkers", "").split()]
            sources += [os.path.join(test_dir, s) for s in cfg["tb"].split()]
            command = ["verilator", "--binary", "--timing", "--assert",
                       "-Wno-fatal", "-Wno-lint", "-Wno-style",
                       "--x-assign", "unique", "--x-initial", "unique",
                       "-j", str(jobs), "-O2",
                       # The benches are compile bound, so the C++ is built unoptimized
                       "--MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
                       "-I" + os.path.join(ROOT, "rtl", "include"),
                       "-I" + os.path.join(ROOT, "dv", "checkers"),
                       "-I" + test_dir,
                       "--top-module", cfg["top"], f"-GLANES={lanes}",
                       "--Mdir", os.path.join(out, "obj"), "-o", "sim"]
            command += ["+define+" + d for d in cfg.get("defines", "").split()]
            command += sources
            code, _ = run_step(command, out, log, timeout)
            if code:
                return "FAIL", "verilator exited %d" % code, start
            command = [os.path.join(out, "obj", "sim"),
                       "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
            command += cfg.get("plusargs", "").split()
            code, text = run_step(command, out, log, timeout)
            if code:
                return "FAIL", "simulation exited %d" % code, start
            if "TEST FAILED" in text or "TEST PASSED" not in text:
                return "FAIL", "no TEST PASSED line", start
            if "post" in cfg:
                code, text = run_step([sys.executable,
                                       os.path.join(test_dir, cfg["post"]),
                                       "--out", out, "--lanes", str(lanes),
                                       "--seed", seed], test_dir, log, timeout)
                if code or "TEST PASSED" not in text:
                    return "FAIL", "post check failed", start
        except subprocess.TimeoutExpired:
            return "FAIL", "time-out", start
        except OSError as error:
            return "FAIL", str(error), start
    # Drop the compiled model of a passing run, because a full run would otherwise hold tens of GB
    shutil.rmtree(os.path.join(out, "obj"), ignore_errors=True)
    return "PASS", "", start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", help="test names (default: all)")
    parser.add_argument("--builds", default="small large")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()

    names = args.tests or sorted(
        entry for entry in os.listdir(TB_DIR)
        if os.path.exists(os.path.join(TB_DIR, entry, "test.cfg")))
    runs = []
    for name in names:
        cfg = read_cfg(name)
        for build in cfg["builds"].split():
            if build in args.builds.split():
                runs.append((name, build, cfg))
    if not runs:
        print("no tests selected")
        return 1

    # Simulations run on one core, so one run per core keeps the machine busy; the longest runs
    # start first, and the compile steps share the cores with two jobs each
    workers = max(1, min(len(runs), args.jobs))
    compile_jobs = 2
    runs.sort(key=lambda run: -int(run[2].get("timeout", "600")))
    print(f"running {len(runs)} test runs, {workers} at a time", flush=True)
    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        futures = {pool.submit(run_one, n, b, c, compile_jobs): (n, b, c)
                   for n, b, c in runs}
        for future in concurrent.futures.as_completed(futures):
            name, build, cfg = futures[future]
            status, reason, start = future.result()
            seconds = time.time() - start
            label = f"{name} [{build}]"
            if status == "PASS":
                passed += 1
                print(f"PASS  {label}  {seconds:.0f} s", flush=True)
            elif "known_issue" in cfg:
                known += 1
                print(f"KNOWN {label}  {reason}  (known issue: "
                      f"{cfg['known_issue']})", flush=True)
            else:
                failed += 1
                log = os.path.join(BUILD_ROOT, "test", f"{name}_{build}", "run.log")
                print(f"FAIL  {label}  {reason}  see {os.path.relpath(log, ROOT)}", flush=True)
    if known:
        print(f"{known} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
