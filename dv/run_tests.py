#!/usr/bin/env python3
"""Build and run the self-checking tests under dv/tb."""

import argparse
import os
import queue
import re
import shutil
import hashlib
import signal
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
              "timeout", "known_issue", "known_failure", "post", "plusargs", "defines", "script",
              "cases", "case_seeds", "cxx_opt"}
# Keys that may be given more than once, each line adding one value
LIST_KEYS = {"known_failure"}
# Steps of a run that a known failure can name, and the line of a step's output that reports a
# failure. The $stop line that follows every failed assertion adds nothing to the message before it.
FAILURE_STEPS = ("gen", "sim", "post", "script")
FAILURE_LINE = re.compile(r"TEST FAILED|\bERROR\b|%Error|%Fatal|Assertion failed|Traceback|"
                          r"Segmentation fault|core dumped")
STOP_LINE = re.compile(r"%Error: \S+: Verilog \$stop$")
# A simulator error line fails a simulation even when the run goes on past it (an error limit)
SIM_ERROR_LINE = re.compile(r"%Error|%Fatal|Assertion failed")
# Exit codes of a step that ends on a failed check, the others being crashes or signals
CHECK_EXIT_CODES = (0, 1)
NOW_PASSES = "known issue now passes: remove its known_issue line"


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
            if key in LIST_KEYS:
                cfg.setdefault(key, []).append(value)
            else:
                cfg[key] = value
    # A script test runs one Python check and builds no simulation
    needed = ("builds", "script") if "script" in cfg else ("top", "builds", "tb")
    for key in needed:
        if key not in cfg:
            raise ValueError(f"{path}: missing key '{key}'")
    for build in cfg["builds"].split():
        if build not in BUILD_LANES:
            raise ValueError(f"{path}: unknown build '{build}'")
    if "case_seeds" in cfg and len(cfg["case_seeds"].split()) != len(cfg.get("cases", "").split()):
        raise ValueError(f"{path}: case_seeds needs one seed per case")
    if ("known_issue" in cfg) != ("known_failure" in cfg):
        raise ValueError(f"{path}: known_issue and known_failure go together")
    for build in cfg["builds"].split() if "known_issue" in cfg else ():
        try:
            known_failure(cfg, build)
        except ValueError as error:
            raise ValueError(f"{path}: {error}") from None
    return cfg


def known_failure(cfg, build):
    """Step and message patterns of the failure that a known issue names in a build, or None.

    Every known_failure line reads 'STEP: REGEX' or 'STEP BUILD: REGEX' and names one message of the
    failing step's output. A run fails in one step, so all lines of a build name the same step."""
    if "known_failure" not in cfg:
        return None
    steps, patterns = set(), []
    for value in cfg["known_failure"]:
        match = re.fullmatch(r"(\w+)(?: (\w+))?: (.+)", value)
        if not match or match.group(1) not in FAILURE_STEPS or \
                match.group(2) not in (None,) + tuple(BUILD_LANES):
            raise ValueError(f"known_failure '{value}' is not 'STEP: REGEX' or 'STEP BUILD: REGEX' "
                             f"with a step of {', '.join(FAILURE_STEPS)}")
        if match.group(2) not in (None, build):
            continue
        try:
            patterns.append(re.compile(match.group(3)))
        except re.error as error:
            raise ValueError(f"known_failure '{value}': {error}") from None
        steps.add(match.group(1))
    if len(steps) != 1:
        raise ValueError(f"known_failure names {len(steps)} steps for the {build} build, one needed")
    return steps.pop(), patterns


def failure_lines(output):
    """Lines of a step's output that report a failure."""
    return [line.rstrip() for line in output.splitlines()
            if FAILURE_LINE.search(line) and not STOP_LINE.search(line.rstrip())]


def judge(cfg, build, status, reason, failure):
    """Status and reason of a finished run under the known-issue rule.

    A run of a known issue is KNOWN only when it failed in the named step on a failed check (no
    time-out, exit code 0 or 1), that step reported the failure in at least one failure line, every
    pattern matches a line of that step's output, and every failure line of it matches a pattern.
    Any other failure is a FAIL, and so is a pass."""
    if "known_issue" not in cfg:
        return status, reason
    if status == "PASS":
        return "FAIL", NOW_PASSES
    step, patterns = known_failure(cfg, build)
    if not failure or failure["step"] != step:
        where = f"the {failure['step']} step" if failure else "the model build or the runner"
        return "FAIL", f"{reason}, not the known failure: it failed in {where}, not in {step}"
    if failure["code"] is None:
        return "FAIL", f"{reason}, not the known failure: the {step} step did not end"
    if failure["code"] not in CHECK_EXIT_CODES:
        return "FAIL", f"{reason}, not the known failure: the {step} step exited {failure['code']}"
    # A step that ends without reporting a failure did not finish its checks
    reported = failure_lines(failure["output"])
    if not reported:
        return "FAIL", f"{reason}, not the known failure: the {step} step reported no failure line"
    for line in reported:
        if not any(pattern.search(line) for pattern in patterns):
            return "FAIL", f"{reason}, not the known failure: '{line[:160]}'"
    lines = [line.rstrip() for line in failure["output"].splitlines()]
    for pattern in patterns:
        if not any(pattern.search(line) for line in lines):
            return "FAIL", f"{reason}, not the known failure: no line matches '{pattern.pattern}'"
    return "KNOWN", f"{reason} as listed"


def result_of(output, name, build):
    """Status and reason of one run from the lines that the runner printed, or None."""
    label = f"{name} [{build}]"
    for line in output.splitlines():
        for status in ("PASS", "KNOWN", "FAIL"):
            if line.startswith(f"{status:5} {label}  "):
                reason = line[len(f"{status:5} {label}  "):]
                return status, reason.split("  see ")[0].split("  (known issue: ")[0]
    return None


def filelist_sources(path):
    sources = []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line and not line.startswith("+") and not line.startswith("-"):
                sources.append(line)
    return sources


def run_step(command, cwd, log, timeout, env=None, times=None, phase=None, record=None):
    """Run one step of a run. A record, when given, keeps the step's name, exit code and output,
    with no exit code when the step did not end."""
    log.write("$ " + " ".join(command) + "\n")
    log.flush()
    begin = time.time()
    usage = [0.0]
    if record is not None:
        record.update(step=phase, code=None, output="")
    try:
        code, output = run_command(command, cwd, log, timeout, env, usage)
        if record is not None:
            record.update(code=code, output=output)
        return code, output
    except subprocess.TimeoutExpired as expired:
        if record is not None:
            record["output"] = expired.output or ""
        raise
    finally:
        if times is not None:
            times[phase] = times.get(phase, 0.0) + time.time() - begin
            times[phase + "_cpu"] = times.get(phase + "_cpu", 0.0) + usage[0]


# Process groups of the steps under way, ended when the runner stops early
RUNNING = set()
RUNNING_LOCK = threading.Lock()
STOPPED = threading.Event()


def stop_running():
    with RUNNING_LOCK:
        STOPPED.set()
        for group in RUNNING:
            try:
                os.killpg(group, signal.SIGKILL)
            except ProcessLookupError:
                pass


def run_command(command, cwd, log, timeout, env, usage):
    """Run a command in a process group of its own, which a time-out ends whole, and add up the
    CPU time of the command and all its children."""
    with RUNNING_LOCK:
        if STOPPED.is_set():
            raise OSError("the runner was stopped")
        process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, env=env,
                                   start_new_session=True)
        RUNNING.add(process.pid)
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    try:
        output = process.stdout.read()
        _, status, rusage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
        process.stdout.close()
        with RUNNING_LOCK:
            RUNNING.discard(process.pid)
    process.returncode = os.waitstatus_to_exitcode(status)
    usage[0] = rusage.ru_utime + rusage.ru_stime
    log.write(output)
    if expired.is_set():
        raise subprocess.TimeoutExpired(command, timeout, output)
    return process.returncode, output


SOURCE_EXTS = (".v", ".sv", ".svh", ".vh", ".h")
COVER_DIR = os.path.join(ROOT, "dv", "coverage")
# A coverage build counts lines, branches and the cover points of dv/coverage. Its models run
# slower, so each step gets twice its time-out.
COVERAGE = {"on": False}
COVERAGE_TIMEOUT_SCALE = 2
# Every model links the same Verilator runtime objects, which ccache builds once a run
CXX_CACHE = "ccache"


def cover_modules(sources):
    """Cover modules of the units whose top module is among the sources. pkd_<unit>_cov.sv binds
    to pkd_<unit>, so a model gets the cover points of every unit it holds."""
    found = []
    for entry in sorted(os.listdir(COVER_DIR)):
        match = re.fullmatch(r"pkd_(\w+)_cov\.sv", entry)
        if match:
            unit = match.group(1)
            if os.path.join(ROOT, "rtl", unit, f"pkd_{unit}.v") in sources:
                found.append(os.path.join(COVER_DIR, entry))
    return found


def compile_command(name, build, cfg, jobs):
    """Verilator command of a run, without its output folder."""
    test_dir = os.path.join(TB_DIR, name)
    sources = []
    if "filelist" in cfg:
        sources += [os.path.join(ROOT, s) for s in filelist_sources(cfg["filelist"])]
    sources += [os.path.join(ROOT, s) for s in cfg.get("rtl", "").split()]
    sources += [os.path.join(ROOT, s) for s in cfg.get("checkers", "").split()]
    if COVERAGE["on"]:
        sources += cover_modules(sources)
    sources += [os.path.normpath(os.path.join(test_dir, s)) for s in cfg["tb"].split()]
    optimize = cfg.get("cxx_opt", "-O0")
    # Most benches are compile bound, so their C++ is built unoptimized unless the test asks for
    # more. An unoptimized model is built as one C++ file, which parses the headers once and needs no
    # precompiled header, and an optimized one is split into files for two jobs.
    single = "VM_PARALLEL_BUILDS=0 " if optimize == "-O0" else ""
    command = ["verilator", "--binary", "--timing", "--assert",
               "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique",
               "-j", str(jobs), "-O2",
               "--MAKEFLAGS", "{0}OPT_FAST={1} OPT_SLOW=-O0 OPT_GLOBAL={1} OBJCACHE={2}".format(
                   single, optimize, CXX_CACHE),
               "-I" + os.path.join(ROOT, "rtl", "include"),
               "-I" + os.path.join(ROOT, "dv", "checkers"),
               "-I" + test_dir,
               "--top-module", cfg["top"], f"-GLANES={BUILD_LANES[build]}"]
    if COVERAGE["on"]:
        command += ["--coverage-line", "--coverage-user", "-I" + COVER_DIR]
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
    """Compiled models shared between runs, each built once by the first run that needs it.

    A model is new, building or built. The scheduler hands out no run of a model that is building,
    so the runs of a model wait in the queue and not on a worker."""

    def __init__(self):
        self.lock = threading.Lock()
        self.changed = threading.Condition(self.lock)
        self.entries = {}

    def users(self, key, count):
        self.entries[key] = {"lock": threading.Lock(), "code": None, "left": count, "ok": True,
                             "state": "new"}

    def take(self, key):
        """Whether a run of the model can start now, marking a new model as building. Call with
        the lock held."""
        entry = self.entries[key]
        if entry["state"] == "building":
            return False
        if entry["state"] == "new":
            entry["state"] = "building"
        return True

    def build(self, key, command, log, timeout, times):
        folder = os.path.join(BUILD_ROOT, "test", "_model", key)
        entry = self.entries[key]
        begin = time.time()
        with entry["lock"]:
            times["wait"] = time.time() - begin
            if entry["code"] is None:
                shutil.rmtree(folder, ignore_errors=True)
                os.makedirs(folder)
                with open(os.path.join(folder, "build.log"), "w") as build_log:
                    try:
                        entry["code"], _ = run_step(
                            command + ["--Mdir", os.path.join(folder, "obj"), "-o", "sim"],
                            folder, build_log, timeout, times=times, phase="compile")
                    except subprocess.TimeoutExpired:
                        entry["code"] = "time-out"
                with self.changed:
                    entry["state"] = "built"
                    self.changed.notify_all()
            log.write("shared model %s, built by the first run that needed it, log %s\n" % (
                os.path.relpath(folder, ROOT), os.path.join(folder, "build.log")))
            return entry["code"], os.path.join(folder, "obj", "sim")

    def done(self, key, passed):
        """Remove a shared model once every run of it is over and all of them passed."""
        with self.changed:
            entry = self.entries[key]
            entry["left"] -= 1
            entry["ok"] = entry["ok"] and passed
            # A run that stopped before its build hands the model on to the next run
            if entry["state"] == "building" and entry["code"] is None:
                entry["state"] = "new"
                self.changed.notify_all()
            if entry["left"] == 0 and entry["ok"]:
                shutil.rmtree(os.path.join(BUILD_ROOT, "test", "_model", key), ignore_errors=True)


def run_name(name, case):
    return f"{name}_{case}" if case else name


def run_one(name, build, cfg, jobs, models=None, key=None, case=None):
    times = {}
    failure = {}
    status, reason, start = run_test(name, build, cfg, jobs, models, key, case, times, failure)
    if key is not None:
        models.done(key, status == "PASS")
    status, reason = judge(cfg, build, status, reason, failure if status != "PASS" else None)
    return status, reason, start, times


class SharedLog:
    """Run log that the generator and the model build write to from two threads."""

    def __init__(self, handle):
        self.handle = handle
        self.lock = threading.Lock()

    def write(self, text):
        with self.lock:
            self.handle.write(text)

    def flush(self):
        with self.lock:
            self.handle.flush()


def compile_model(name, build, cfg, jobs, models, key, out, log, timeout, times, model):
    """Build the model of a run, or take its shared model, and note the outcome in model."""
    command = compile_command(name, build, cfg, jobs)
    model["code"], model["sim"] = "no build", None
    try:
        if key is None:
            folder = os.path.join(out, "obj")
            build_path = os.path.join(out, "build.log")
            log.write("model of its own, log %s\n" % build_path)
            with open(build_path, "w") as build_log:
                model["code"], _ = run_step(command + ["--Mdir", folder, "-o", "sim"], out,
                                            build_log, timeout, times=times, phase="compile")
            model["sim"] = os.path.join(folder, "sim")
        else:
            model["code"], model["sim"] = models.build(key, command, log, timeout, times)
    except subprocess.TimeoutExpired:
        model["code"] = "time-out"
    except OSError as error:
        model["code"] = str(error)


def run_test(name, build, cfg, jobs, models, key, case, times, failure):
    lanes = BUILD_LANES[build]
    seed = cfg.get("seed", "1")
    # A case can run on a seed of its own, which also draws the random initial state
    if case and "case_seeds" in cfg:
        seed = cfg["case_seeds"].split()[cfg["cases"].split().index(case)]
    timeout = int(cfg.get("timeout", "600"))
    if COVERAGE["on"]:
        timeout *= COVERAGE_TIMEOUT_SCALE
    test_dir = os.path.join(TB_DIR, name)
    out = os.path.join(BUILD_ROOT, "test", f"{run_name(name, case)}_{build}")
    # A test with cases runs once per case, each step told its case
    case_args = ["--case", case] if case else []
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    start = time.time()
    with open(os.path.join(out, "run.log"), "w") as handle:
        log = SharedLog(handle)
        try:
            # Build the model while the generator runs, because the two are independent
            model = {}
            compiler = None
            if "script" not in cfg:
                compiler = threading.Thread(target=compile_model, args=(
                    name, build, cfg, jobs, models, key, out, log, timeout, times, model))
                compiler.start()
            try:
                gen = os.path.join(test_dir, "gen.py")
                if os.path.exists(gen):
                    code, _ = run_step([sys.executable, gen, "--out", out,
                                        "--lanes", str(lanes), "--seed", seed] + case_args,
                                       test_dir, log, timeout, times=times, phase="gen",
                                       record=failure)
                    if code:
                        return "FAIL", "generator exited %d" % code, start
            finally:
                if compiler is not None:
                    compiler.join()
            if "script" in cfg:
                code, text = run_step([sys.executable,
                                       os.path.join(test_dir, cfg["script"]),
                                       "--out", out, "--lanes", str(lanes),
                                       "--seed", seed] + case_args, test_dir, log, timeout,
                                       times=times, phase="script", record=failure)
                if code or "TEST FAILED" in text or "TEST PASSED" not in text:
                    return "FAIL", "script check failed", start
                return "PASS", "", start
            code, sim = model["code"], model["sim"]
            if code:
                failure.clear()
            if code == "time-out":
                return "FAIL", "time-out of the model build", start
            if code:
                return "FAIL", "verilator exited %s" % code, start
            command = [sim, "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
            command += cfg.get("plusargs", "").split()
            post_command = command
            if COVERAGE["on"]:
                # A post step that runs the model again writes a data file of its own
                post_command = command + ["+verilator+coverage+file+" +
                                          os.path.join(out, "coverage_post.dat")]
                command = command + ["+verilator+coverage+file+" +
                                     os.path.join(out, "coverage.dat")]
            code, text = run_step(command, out, log, timeout, times=times, phase="sim",
                                  record=failure)
            if code:
                return "FAIL", "simulation exited %d" % code, start
            if "TEST FAILED" in text or "TEST PASSED" not in text:
                return "FAIL", "no TEST PASSED line", start
            if any(SIM_ERROR_LINE.search(line) for line in text.splitlines()):
                return "FAIL", "simulator error line", start
            if "post" in cfg:
                # Give the post step the simulation command, so it can run the same model again
                env = dict(os.environ, PKD_SIM_COMMAND=" ".join(post_command))
                code, text = run_step([sys.executable,
                                       os.path.join(test_dir, cfg["post"]),
                                       "--out", out, "--lanes", str(lanes),
                                       "--seed", seed] + case_args, test_dir, log, timeout,
                                      env=env, times=times, phase="post", record=failure)
                if code or "TEST FAILED" in text or "TEST PASSED" not in text:
                    return "FAIL", "post check failed", start
        except subprocess.TimeoutExpired:
            return "FAIL", "time-out", start
        except OSError as error:
            failure.clear()
            return "FAIL", str(error), start
    # Drop the compiled model of a passing run, because a full run would otherwise hold tens of GB
    shutil.rmtree(os.path.join(out, "obj"), ignore_errors=True)
    return "PASS", "", start


PHASES = ("gen", "wait", "compile", "sim", "post", "script")


def collect(runs, keys, results, timing):
    """Print every run as it ends, note its step times, and return the known issues that passed."""
    passing_known = []
    for _ in range(len(runs)):
        i, (status, reason, start, times) = results.get()
        name, build, cfg, case = runs[i]
        seconds = time.time() - start
        label = f"{run_name(name, case)} [{build}]"
        parts = ", ".join(f"{phase} {times[phase]:.0f}" for phase in PHASES if phase in times)
        if status == "PASS":
            print(f"PASS  {label}  {seconds:.0f} s ({parts})", flush=True)
        elif status == "KNOWN":
            print(f"KNOWN {label}  {reason}  (known issue: "
                  f"{cfg['known_issue']})", flush=True)
        else:
            log = os.path.join(BUILD_ROOT, "test", f"{run_name(name, case)}_{build}",
                               "run.log")
            print(f"FAIL  {label}  {reason}  see {os.path.relpath(log, ROOT)}", flush=True)
            if reason == NOW_PASSES:
                passing_known.append(label)
        timing.append((run_name(name, case), build, keys[i] or "own", status, seconds, times))
    return passing_known


def write_times(timing, wall):
    """Write the seconds of every step of every run, and print the totals."""
    path = os.path.join(BUILD_ROOT, "test", "times.tsv")
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write("\t".join(("run", "build", "model", "status", "total") + PHASES +
                                tuple(phase + "_cpu" for phase in PHASES)) + "\n")
        for name, build, key, status, seconds, times in sorted(timing, key=lambda row: -row[4]):
            handle.write("\t".join([name, build, key, status, f"{seconds:.1f}"] +
                                   [f"{times.get(phase, 0.0):.1f}" for phase in PHASES] +
                                   [f"{times.get(phase + '_cpu', 0.0):.1f}" for phase in PHASES]) +
                         "\n")
    cpu = {phase: sum(times.get(phase + "_cpu", 0.0) for *_, times in timing) for phase in PHASES}
    print(f"wall {wall:.0f} s, CPU time per phase: " +
          ", ".join(f"{phase} {cpu[phase]:.0f} s" for phase in PHASES if phase != "wait") +
          f", step times in {os.path.relpath(path, ROOT)}", flush=True)


def write_coverage_list(runs, timing):
    """Copy the coverage data of every simulation run into one folder, and list every run with
    the file it must have left, so that the report can tell a missing file from an unused one."""
    folder = os.path.join(BUILD_ROOT, "coverage")
    data = os.path.join(folder, "data")
    os.makedirs(data, exist_ok=True)
    status = {(row[0], row[1]): row[3] for row in timing}
    missing = 0
    with open(os.path.join(folder, "runs.tsv"), "w") as handle:
        handle.write("run\tbuild\tstatus\tdata\n")
        for name, build, cfg, case in runs:
            if "script" in cfg:
                continue
            label = f"{run_name(name, case)}_{build}"
            out = os.path.join(BUILD_ROOT, "test", label)
            for source, suffix in (("coverage.dat", ""), ("coverage_post.dat", "_post")):
                path = os.path.join(out, source)
                target = os.path.join(data, label + suffix + ".dat")
                if os.path.exists(path):
                    shutil.copyfile(path, target)
                elif suffix:
                    continue
                else:
                    missing += 1
                handle.write("\t".join((run_name(name, case), build,
                                        status.get((run_name(name, case), build), "FAIL"),
                                        os.path.relpath(target, folder))) + "\n")
    print(f"coverage data of the runs in {os.path.relpath(data, ROOT)}, list in "
          f"{os.path.relpath(os.path.join(folder, 'runs.tsv'), ROOT)}, {missing} files missing",
          flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", help="test names (default: all)")
    parser.add_argument("--builds", nargs="+", default=["small large"],
                        help="builds to run, as one or several words")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point coverage and keep the data "
                             "of every run in the coverage folder of the build folder")
    args = parser.parse_args()
    COVERAGE["on"] = args.coverage
    builds = " ".join(args.builds).split()
    unknown = [word for word in builds if word not in BUILD_LANES]
    if unknown:
        # A test name placed after --builds would otherwise be taken as a build and run the whole suite
        print(f"unknown build {', '.join(unknown)}: the builds are {', '.join(BUILD_LANES)}")
        return 1
    for tool in ("verilator", "ccache"):
        if shutil.which(tool) is None:
            print(f"missing tool: {tool}")
            return 1

    names = args.tests or sorted(
        entry for entry in os.listdir(TB_DIR)
        if os.path.exists(os.path.join(TB_DIR, entry, "test.cfg")))
    runs = []
    for name in names:
        cfg = read_cfg(name)
        for build in cfg["builds"].split():
            if build in builds:
                for case in cfg.get("cases", "").split() or [None]:
                    runs.append((name, build, cfg, case))
    if not runs:
        print("no tests selected")
        return 1

    # Simulations run on one core, so one run per core keeps the machine busy, and the compile
    # steps share the cores with two jobs each
    workers = max(1, min(len(runs), args.jobs))
    compile_jobs = 2
    models = Models()
    keys = [model_key(n, b, c, compile_jobs) for n, b, c, _ in runs]
    counts = {}
    for key in keys:
        if key is not None:
            counts[key] = counts.get(key, 0) + 1
    shared_keys = [key if counts.get(key, 0) > 1 else None for key in keys]
    for key, count in counts.items():
        if count > 1:
            models.users(key, count)

    # Start the runs with the longest time-outs first, and the builds of the most shared models
    # first among equals
    pending = sorted(range(len(runs)), key=lambda i: (
        -int(runs[i][2].get("timeout", "600")), -counts.get(keys[i], 0), i))
    shared = sum(1 for count in counts.values() if count > 1)
    models_total = len(counts) + keys.count(None) - sum(1 for i in pending if "script" in runs[i][2])
    runtime = os.path.join(BUILD_ROOT, "test", "_runtime", str(os.getpid()))
    os.environ["CCACHE_DIR"] = runtime
    print(f"running {len(runs)} test runs on {models_total} compiled models, {workers} at a time, "
          f"{sum(counts[k] for k in counts if counts[k] > 1)} of the runs on {shared} shared "
          f"models", flush=True)
    if COVERAGE["on"]:
        shutil.rmtree(os.path.join(BUILD_ROOT, "coverage"), ignore_errors=True)
        print("coverage build: --coverage-line --coverage-user and the cover modules of "
              + os.path.relpath(COVER_DIR, ROOT), flush=True)

    def next_run():
        with models.changed:
            while pending:
                for position, i in enumerate(pending):
                    if shared_keys[i] is None or models.take(shared_keys[i]):
                        del pending[position]
                        return i
                models.changed.wait()
            return None

    results = queue.Queue()

    def worker():
        while True:
            i = next_run()
            if i is None:
                return
            name, build, cfg, case = runs[i]
            try:
                outcome = run_one(name, build, cfg, compile_jobs, models, shared_keys[i], case)
            except Exception as error:  # a runner fault fails the run and keeps the others going
                outcome = ("FAIL", "runner error: %s" % error, time.time(), {})
            results.put((i, outcome))

    timing = []
    begin = time.time()
    threads = [threading.Thread(target=worker, daemon=True) for _ in range(workers)]
    for thread in threads:
        thread.start()
    # The steps run in process groups of their own, which a stop of the runner must end too
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(128 + number))
    passing_known = []
    try:
        passing_known = collect(runs, keys, results, timing)
    finally:
        stop_running()
    passed = sum(1 for row in timing if row[3] == "PASS")
    known = sum(1 for row in timing if row[3] == "KNOWN")
    failed = len(timing) - passed - known
    shutil.rmtree(runtime, ignore_errors=True)
    write_times(timing, time.time() - begin)
    if COVERAGE["on"]:
        write_coverage_list(runs, timing)
    if known:
        print(f"{known} known issues failed as listed")
    if passing_known:
        print(f"{len(passing_known)} known issues now pass and count as failed, remove their "
              f"known_issue lines: {', '.join(passing_known)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
