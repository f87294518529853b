#!/usr/bin/env python3
"""Build and run the self-checking tests under dv/tb."""

import argparse
import concurrent.futures
import os
import shutil
import hashlib
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TB_DIR = os.path.join(ROOT, "dv", "tb")
BUILD_LANES = {"small": 1, "large": 4}
# A separate build folder lets several test runs share one checkout
BUILD_ROOT = os.environ.get("PKD_BUILD_DIR", os.path.join(ROOT, "build"))
KNOWN_KEYS = {"top", "builds", "rtl", "filelist", "tb", "checkers", "seed",
              "timeout", "known_issue", "post", "plusargs", "defines", "script",
              "cases", "cxx_opt"}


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


def run_step(command, cwd, log, timeout, env=None):
    log.write("$ " + " ".join(command) + "\n")
    log.flush()
    result = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True,
                            timeout=timeout, env=env)
    log.write(result.stdout)
    return result.returncode, result.stdout


SOURCE_EXTS = (".v", ".sv", ".svh", ".vh", ".h")


def compile_command(name, build, cfg, jobs):
    """Verilator command of a run, without its output folder."""
    test_dir = os.path.join(TB_DIR, name)
    sources = []
    if "filelist" in cfg:
        sources += [os.path.join(ROOT, s) for s in filelist_sources(cfg["filelist"])]
    sources += [os.path.join(ROOT, s) for s in cfg.get("rtl", "").split()]
    sources += [os.path.join(ROOT, s) for s in cfg.get("checkers", "").split()]
    sources += [os.path.normpath(os.path.join(test_dir, s)) for s in cfg["tb"].split()]
    command = ["verilator", "--binary", "--timing", "--assert",
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique",
               "-j", str(jobs), "-O2",
               # Most benches are compile bound, so their C++ is built unoptimized unless the
               # test asks for more
               "--MAKEFLAGS", "OPT_FAST={0} OPT_SLOW=-O0 OPT_GLOBAL={0}".format(
                   cfg.get("cxx_opt", "-O0")),
               "-I" + os.path.join(ROOT, "rtl", "include"),
               "-I" + os.path.join(ROOT, "dv", "checkers"),
               "-I" + test_dir,
               "--top-module", cfg["top"], f"-GLANES={BUILD_LANES[build]}"]
    command += ["+define+" + d for d in cfg.get("defines", "").split()]
    command += sources
    return command


def model_key(name, build, cfg, jobs):
    """Key of a compiled model that runs of several tests can share, or None.

    A test folder that holds its own source or include file may change what the bench includes, so
    its runs get a model of their own."""
    if "script" in cfg:
        return None
    test_dir = os.path.join(TB_DIR, name)
    listed = {os.path.normpath(os.path.join(test_dir, s)) for s in cfg["tb"].split()}
    for entry in os.listdir(test_dir):
        path = os.path.join(test_dir, entry)
        if entry.endswith(SOURCE_EXTS) and path not in listed:
            return None
    command = [part for part in compile_command(name, build, cfg, jobs)
               if part != "-I" + test_dir]
    return hashlib.sha1("\0".join(command).encode()).hexdigest()[:12]


class Models:
    """Compiled models shared between runs, each built once by the first run that needs it."""

    def __init__(self):
        self.lock = threading.Lock()
        self.entries = {}

    def users(self, key, count):
        self.entries[key] = {"lock": threading.Lock(), "code": None, "left": count, "ok": True}

    def build(self, key, command, log, timeout):
        folder = os.path.join(BUILD_ROOT, "test", "_model", key)
        entry = self.entries[key]
        with entry["lock"]:
            if entry["code"] is None:
                shutil.rmtree(folder, ignore_errors=True)
                os.makedirs(folder)
                with open(os.path.join(folder, "build.log"), "w") as build_log:
                    try:
                        entry["code"], _ = run_step(
                            command + ["--Mdir", os.path.join(folder, "obj"), "-o", "sim"],
                            folder, build_log, timeout)
                    except subprocess.TimeoutExpired:
                        entry["code"] = "time-out"
            log.write("shared model %s, built by the first run that needed it, log %s\n" % (
                os.path.relpath(folder, ROOT), os.path.join(folder, "build.log")))
            return entry["code"], os.path.join(folder, "obj", "sim")

    def done(self, key, passed):
        """Remove a shared model once every run of it is over and all of them passed."""
        with self.lock:
            entry = self.entries[key]
            entry["left"] -= 1
            entry["ok"] = entry["ok"] and passed
            if entry["left"] == 0 and entry["ok"]:
                shutil.rmtree(os.path.join(BUILD_ROOT, "test", "_model", key), ignore_errors=True)


def run_name(name, case):
    return f"{name}_{case}" if case else name


def run_one(name, build, cfg, jobs, models=None, key=None, case=None):
    status, reason, start = run_test(name, build, cfg, jobs, models, key, case)
    if key is not None:
        models.done(key, status == "PASS")
    return status, reason, start


def run_test(name, build, cfg, jobs, models, key, case):
    lanes = BUILD_LANES[build]
    seed = cfg.get("seed", "1")
    timeout = int(cfg.get("timeout", "600"))
    test_dir = os.path.join(TB_DIR, name)
    out = os.path.join(BUILD_ROOT, "test", f"{run_name(name, case)}_{build}")
    # A test with cases runs once per case, each step told its case
    case_args = ["--case", case] if case else []
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    start = time.time()
    with open(os.path.join(out, "run.log"), "w") as log:
        try:
            gen = os.path.join(test_dir, "gen.py")
            if os.path.exists(gen):
                code, _ = run_step([sys.executable, gen, "--out", out,
                                    "--lanes", str(lanes), "--seed", seed] + case_args,
                                   test_dir, log, timeout)
                if code:
                    return "FAIL", "generator exited %d" % code, start
            if "script" in cfg:
                code, text = run_step([sys.executable,
                                       os.path.join(test_dir, cfg["script"]),
                                       "--out", out, "--lanes", str(lanes),
                                       "--seed", seed] + case_args, test_dir, log, timeout)
                if code or "TEST FAILED" in text or "TEST PASSED" not in text:
                    return "FAIL", "script check failed", start
                return "PASS", "", start
            command = compile_command(name, build, cfg, jobs)
            if key is None:
                sim = os.path.join(out, "obj", "sim")
                code, _ = run_step(command + ["--Mdir", os.path.join(out, "obj"), "-o", "sim"],
                                   out, log, timeout)
            else:
                code, sim = models.build(key, command, log, timeout)
                if code == "time-out":
                    return "FAIL", "time-out of the shared model build", start
            if code:
                return "FAIL", "verilator exited %s" % code, start
            command = [sim, "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
            command += cfg.get("plusargs", "").split()
            code, text = run_step(command, out, log, timeout)
            if code:
                return "FAIL", "simulation exited %d" % code, start
            if "TEST FAILED" in text or "TEST PASSED" not in text:
                return "FAIL", "no TEST PASSED line", start
            if "post" in cfg:
                # Give the post step the simulation command, so it can run the same model again
                env = dict(os.environ, PKD_SIM_COMMAND=" ".join(command))
                code, text = run_step([sys.executable,
                                       os.path.join(test_dir, cfg["post"]),
                                       "--out", out, "--lanes", str(lanes),
                                       "--seed", seed] + case_args, test_dir, log, timeout,
                                      env=env)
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
                for case in cfg.get("cases", "").split() or [None]:
                    runs.append((name, build, cfg, case))
    if not runs:
        print("no tests selected")
        return 1

    # Simulations run on one core, so one run per core keeps the machine busy; the longest runs
    # start first, and the compile steps share the cores with two jobs each
    workers = max(1, min(len(runs), args.jobs))
    compile_jobs = 2
    # Runs that share a model with an earlier run start after the first runs of every model, so
    # they rarely wait for its build
    models = Models()
    keys = [model_key(n, b, c, compile_jobs) for n, b, c, _ in runs]
    counts = {}
    for key in keys:
        if key is not None:
            counts[key] = counts.get(key, 0) + 1
    for key, count in counts.items():
        models.users(key, count)
    order = sorted(range(len(runs)), key=lambda i: -int(runs[i][2].get("timeout", "600")))
    seen = set()
    first, later = [], []
    for i in order:
        if keys[i] is None or keys[i] not in seen:
            first.append(i)
            seen.add(keys[i])
        else:
            later.append(i)
    shared = sum(1 for count in counts.values() if count > 1)
    print(f"running {len(runs)} test runs, {workers} at a time, "
          f"{len(runs) - len(first)} of them on {shared} shared models", flush=True)
    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        futures = {}
        for i in first + later:
            name, build, cfg, case = runs[i]
            key = keys[i] if counts.get(keys[i], 0) > 1 else None
            if keys[i] is not None and key is None:
                models.entries.pop(keys[i], None)
            futures[pool.submit(run_one, name, build, cfg, compile_jobs, models, key,
                                case)] = runs[i]
        for future in concurrent.futures.as_completed(futures):
            name, build, cfg, case = futures[future]
            status, reason, start = future.result()
            seconds = time.time() - start
            label = f"{run_name(name, case)} [{build}]"
            if status == "PASS":
                passed += 1
                print(f"PASS  {label}  {seconds:.0f} s", flush=True)
            elif "known_issue" in cfg:
                known += 1
                print(f"KNOWN {label}  {reason}  (known issue: "
                      f"{cfg['known_issue']})", flush=True)
            else:
                failed += 1
                log = os.path.join(BUILD_ROOT, "test", f"{run_name(name, case)}_{build}",
                                   "run.log")
                print(f"FAIL  {label}  {reason}  see {os.path.relpath(log, ROOT)}", flush=True)
    if known:
        print(f"{known} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
