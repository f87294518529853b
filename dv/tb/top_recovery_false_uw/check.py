#!/usr/bin/env python3
"""Check of the false unique-word test."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_common"))

import toplib  # noqa: E402

SNAPSHOT = "dropout"


def load_lock_check():
    """The lock frame test's check, loaded under its own name beside this one."""
    spec = importlib.util.spec_from_file_location(
        "recovery_lock_check", os.path.join(HERE, "..", "top_recovery_lock", "check.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def counter_snapshots(path):
    """Counter reads of the trace by snapshot name, the final read under the empty name."""
    out = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if parts and parts[0] == "K":
                name = parts[3] if len(parts) > 3 else ""
                out.setdefault(name, {})[toplib.COUNTERS[int(parts[1])]] = int(parts[2])
    return out


def recovery_checks(context, failures, notes):
    """Report the recovery with its candidates, and judge its acquisition and the rise of
    UW_UNCONFIRMED against the false candidates that the generator found before the unique word
    of the first frame after the dropout."""
    setup = context["setup"]
    event = context["events"][0]
    queue = setup["queue"]
    build = "small" if setup["lanes"] == 1 else "large"
    snapshots = counter_snapshots(os.path.join(context["folder"], "trace.txt"))
    if SNAPSHOT not in snapshots or "" not in snapshots:
        failures.append("counter reads at the dropout and at the end missing from the trace")
        return
    total = snapshots[""]["UW_UNCONFIRMED"]
    rise = total - snapshots[SNAPSHOT]["UW_UNCONFIRMED"]
    windows = ", ".join("frame %d positions %d to %d" % (w["frame"], w["first"], w["last"])
                        for w in setup["windows"])
    figure = event.get("figure")
    print("RESULT %s [%s]: planted windows %s; first clean frame %s, %s frame lengths after the "
          "first clean ADC sample; acquisition in sent frame %s, lock frame %s; %d false "
          "candidates before the unique word of sent frame %d, %d of them planted; "
          "UW_UNCONFIRMED +%d over the recovery, %d in the run" % (
              setup["case"], build, windows, event.get("clean_frame"),
              "%.3f" % figure if figure is not None else "none", event.get("acquisition"),
              event.get("lock_frame"), queue["false"], setup["word_frame"], queue["planted"],
              rise, total), flush=True)

    # Every planted candidate before the word must be rejected once, and every false candidate
    # exactly once when the frame sync rules fix their order
    if rise < queue["planted"]:
        failures.append("UW_UNCONFIRMED rose by %d over the recovery, below the %d planted "
                        "candidates before the unique word of sent frame %d" % (
                            rise, queue["planted"], setup["word_frame"]))
    if not queue["exact"]:
        notes.append("acquisition and UW_UNCONFIRMED bounded only: %s" % ", ".join(
            queue["reasons"]))
        return
    if rise != queue["false"]:
        failures.append("UW_UNCONFIRMED rose by %d over the recovery, expected %d, one for each "
                        "false candidate before the unique word of sent frame %d" % (
                            rise, queue["false"], setup["word_frame"]))
    if event.get("acquisition") is not None and event["acquisition"] != setup["word_frame"]:
        failures.append("lock declared in sent frame %d, so the acquisition is in sent frame %d, "
                        "not the first clean unique word in sent frame %d" % (
                            event["lock_frame"], event["acquisition"], setup["word_frame"]))


def main():
    return load_lock_check().main(extra=recovery_checks)


if __name__ == "__main__":
    sys.exit(main())
