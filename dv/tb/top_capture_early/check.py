#!/usr/bin/env python3
"""Check both runs' records and counters after capture writes whose data came before the address."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402


def main():
    args = srclib.arguments(__doc__)
    exp, trace = srclib.load(args.out)
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    srclib.check_reader(chk, trace)
    srclib.check_no_beats(chk, trace, "memory-sourced runs")
    for index, run in enumerate(exp["runs"]):
        srclib.check_clean_run(chk, trace, run, exp["nets"], exp["budget"], index)
    if srclib.ended_early(trace):
        chk.error("the script ended at %s" % srclib.ended_early(trace))

    # Bursts of each run whose data started, and whose data closed, before the address was taken
    previous = dict(bursts=0, ahead=0, first=0)
    for run in exp["runs"]:
        stats = trace["memstats"].get(run.name)
        if stats is None:
            chk.error("%s: no write-channel figures in the trace" % run.name)
            continue
        counts = {key: stats[key] - previous[key] for key in ("bursts", "ahead", "first")}
        print("check: %s: %d write bursts, %d with data before the address, %d of them closed "
              "before it, write data buffer peak %d beats"
              % (run.name, counts["bursts"], counts["ahead"], counts["first"], stats["peak"]),
              flush=True)
        previous = stats
    total = trace["memstats"].get(exp["runs"][-1].name, {}).get("first", 0)
    if total == 0:
        chk.error("no write burst closed its data before its address, so the runs did not reach "
                  "the case of the test")
    return chk.finish("write data before the address, %s" % args.case)


if __name__ == "__main__":
    sys.exit(main())
