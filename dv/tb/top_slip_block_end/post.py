#!/usr/bin/env python3
"""Landings, tags, erasures and decisions of the block-end slips, with a second run aimed at the
block ends from the landings of the first."""

import argparse
import collections
import json
import math
import os
import re
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top"))

import numpy as np  # noqa: E402

import scenario  # noqa: E402
from pkd_model import seq, waveform  # noqa: E402

import gen  # noqa: E402
from gen import FORMAT, KINDS, SLIP_ERASE, THIRDS  # noqa: E402,F401

# Windows per batch of each build at the reset BATCH
COLS = {1: 4, 4: 16}
# On-time items on either side of a mark within which the timing erasure may tag items
TAG_REACH = 8
# Target classes that every kind must land on in the aimed run
CLASSES = ("uw", "header", "pilot")
# Simulator errors a run may print and go on, so that one run reports every landing
ERROR_LIMIT = 1000
# Limit in seconds of the aimed run
AIMED_TIMEOUT = 240
# Margin in symbols that an aimed write should keep from the edges of its target symbol, and the
# chance of a hit that an aimed write should have
MIN_MARGIN = 0.2
GOOD_CHANCE = 0.6
# Weight of an earlier landing aimed at the same block end
LOCAL_WEIGHT = 4
# Runs after the first, each aimed from the landings of the runs before it. The second is made
# only when the first of them misses a block end that it aimed at.
AIMED_RUNS = ("aimed", "reaimed")


def class_of(name):
    return "pilot" if name.startswith("pilot") else name


# Probe and dump

def read_probe(path):
    """Items that the probe logged at the frame unit output, as model items with their clock."""
    items = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0] != "I" or len(words) != 12:
                raise ValueError("unparsed probe line: %s" % line.strip())
            clock, _, mid, tag, slip, pos, kind, desc, lock, tent, before = (int(w)
                                                                            for w in words[1:])
            item = seq.Item(i=0, q=0, tag=bool(tag), mid=bool(mid), slip=slip, type=kind,
                            pos=pos, desc=desc, lock=bool(lock),
                            lock_before=None if before < 0 else bool(before),
                            tentative=bool(tent))
            item.clock = clock
            items.append(item)
    return items


def on_time_stream(items):
    """On-time items of the last lock episode, each with the midpoint that follows it, from its
    first frame start in sync (not an insert)."""
    stream = []
    for item in items:
        sync = item.lock or item.tentative
        if not sync:
            stream = []
            continue
        if not stream:
            if sync and not item.mid and item.pos == 0 and item.slip != seq.SLIP_INSERT:
                stream.append([item, None])
            continue
        if not item.mid:
            stream.append([item, None])
        elif stream[-1][1] is None:
            stream[-1][1] = item
    return stream


def split_frames(stream):
    """Start index in the stream of every frame, at each fall of the position."""
    return [0] + [n for n in range(1, len(stream)) if stream[n][0].pos < stream[n - 1][0].pos]


def marks_of(stream, ends):
    """Every slip mark of the episode: kind, position, the position before it and the block end
    it lands after, if any."""
    marks = []
    for n, (item, _) in enumerate(stream):
        if item.slip not in (seq.SLIP_SKIP, seq.SLIP_INSERT) or n == 0:
            continue
        kind = "skip" if item.slip == seq.SLIP_SKIP else "insert"
        before = stream[n - 1][0].pos
        target = None
        for name, end in ends.items():
            if before == end and item.pos == gen.marked_position(kind, end):
                target = name
        marks.append(dict(kind=kind, pos=item.pos, before=before, target=target, index=n,
                          clock=item.clock))
    return marks


# Checks of one run

def header_erased_bits(frame, fmt):
    """Mode bits of a frame's header whose symbols all carry an erasure tag, which leaves the
    header undecided (frame descriptors in the frame sync section)."""
    header = collections.defaultdict(list)
    for item, _ in frame:
        offset = item.pos - fmt.uw_len
        if item.type == waveform.TYPE_HDR and 0 <= offset < 4 * fmt.hdr_rep:
            header[offset // fmt.hdr_rep].append(item.tag)
    return [b for b in range(4) if header[b] and all(header[b])]


def check_tags(stream, marks, first_sent, failures):
    """Every item tagged in the episode lies within TAG_REACH on-time items of a mark, or is a
    data symbol of a frame whose header is undecided. Frame k of the episode is sent frame
    first_sent + k. Returns the frames with an undecided header, as (frame, bits)."""
    fmt = waveform.FrameFormat(**FORMAT)
    near = np.zeros(len(stream), dtype=bool)
    for mark in marks:
        near[max(mark["index"] - TAG_REACH, 0):mark["index"] + TAG_REACH + 1] = True
    starts = split_frames(stream)
    undecided = []
    for k, (first, last) in enumerate(zip(starts, starts[1:] + [len(stream)])):
        frame = stream[first:last]
        erased_bits = header_erased_bits(frame, fmt)
        if erased_bits:
            undecided.append((k, erased_bits))
        away = [item for n, (item, mid) in enumerate(frame)
                if (item.tag or (mid is not None and mid.tag)) and not near[first + n]
                and not (erased_bits and item.type == waveform.TYPE_DATA)]
        if away:
            slips = ", ".join("%s marked at %d after %d" % (m["kind"], m["pos"], m["before"])
                              for m in marks if first <= m["index"] < last) or "no slip"
            failures.append("sent frame %d (%s): the frame unit tagged %d symbols further than "
                            "%d symbols from every slip, the first at position %d (clock %d)" % (
                                first_sent + k, slips, len(away), TAG_REACH, away[0].pos,
                                away[0].clock))
    return undecided


def failed_bounds(stream):
    """Bounds of the carrier check of the data segments that fail, per frame of the episode,
    from the tags alone. The unique word fails when one of its symbols is tagged or missing,
    because the correlator accepts no window with an erased symbol, and a pilot block fails when
    every one of its symbols is tagged. Bound 0 is the frame's unique word, bound k + 1 its pilot
    block k and the last bound the next frame's unique word."""
    fmt = waveform.FrameFormat(**FORMAT)
    layout = fmt.layout()
    pilot = np.flatnonzero(layout == waveform.TYPE_PILOT)
    blocks = np.split(pilot, np.flatnonzero(np.diff(pilot) != 1) + 1)
    starts = split_frames(stream)
    verdicts = []
    for first, last in zip(starts, starts[1:] + [len(stream)]):
        frame = [item for item, _ in stream[first:last]]
        uw = [item for item in frame if item.pos < fmt.uw_len]
        failed = set()
        if len({item.pos for item in uw}) < fmt.uw_len or any(item.tag for item in uw):
            failed.add(0)
        for k, block in enumerate(blocks):
            own = [item for item in frame if block[0] <= item.pos <= block[-1]]
            if own and all(item.tag for item in own):
                failed.add(k + 1)
        verdicts.append(failed)
    last_bound = len(blocks) + 1
    for k in range(len(verdicts) - 1):
        if 0 in verdicts[k + 1]:
            verdicts[k].add(last_bound)
    return verdicts, last_bound


def segment_erasures(verdicts, last_bound):
    """Frame positions that the demapper erases for the failed bounds of each frame: segment s when
    LO <= s + 1 and s <= HI, with HI open when the frame closed on a failed bound."""
    fmt = waveform.FrameFormat(**FORMAT)
    layout = fmt.layout()
    header_end = fmt.uw_len + 4 * fmt.hdr_rep
    segment = np.full(fmt.frame_len, -1)
    count = 0
    for pos in range(header_end, fmt.frame_len):
        if layout[pos] == waveform.TYPE_DATA:
            if pos > header_end and layout[pos - 1] != waveform.TYPE_DATA:
                count += 1
            segment[pos] = count
    out = []
    for failed in verdicts:
        erased = np.zeros(fmt.frame_len, dtype=bool)
        if failed:
            low = min(failed)
            high = 8191 if last_bound in failed else max(failed)
            erased = (segment >= 0) & (low <= segment + 1) & (segment <= high)
        out.append(erased)
    return out


def expected_erasures(items, stream, lanes, failures):
    """Erased flag of every frame position of the lock episode: the model's slip repair and window
    erasure on the items that the probe logged, and the carrier check of the data segments."""
    cfg = seq.SeqConfig(qshift=scenario.QSHIFT, slip_erase=SLIP_ERASE, cols=COLS[lanes],
                        **{k: v for k, v in FORMAT.items()})
    episodes = seq.repair(items, cfg)
    if len(episodes) != 1:
        failures.append("%d lock episodes in the item stream, one expected" % len(episodes))
    if not episodes:
        return []
    episode = episodes[0]
    erased = np.zeros(len(episode.symbols), dtype=bool)
    for window in seq.windows(episode, cfg):
        erased[cfg.step * window.index:cfg.step * (window.index + 1)] = window.erase
    count = len(episode.symbols) // cfg.frame_len
    verdicts, last_bound = failed_bounds(stream)
    segments = segment_erasures(verdicts, last_bound)
    frames = []
    for k in range(count):
        own = erased[k * cfg.frame_len:(k + 1) * cfg.frame_len].copy()
        if k < len(segments):
            if verdicts[k]:
                print("  frame %d of the episode: failed bounds %s" % (k, sorted(verdicts[k])))
            own |= segments[k]
        frames.append(own)
    return frames


def check_frames(out, items, stream, lanes, failures):
    """Erasures of every delivered frame against the rules, and every unerased decision."""
    fmt = waveform.FrameFormat(**FORMAT)
    data = np.flatnonzero(fmt.layout() == waveform.TYPE_DATA)
    frames = scenario.read_dump(os.path.join(out, "frames_slip.txt"))
    expected = expected_erasures(items, stream, lanes, failures)
    with open(os.path.join(out, "frames_slip.txt")) as handle:
        tail = [int(line.split()[1]) for line in handle if line.startswith("tail")]
    indices = [index for index, _, _ in frames]
    if not indices or indices != list(range(indices[0], indices[0] + len(indices))):
        failures.append("delivered frames %s are not one run of sent frames" % indices)
        return frames
    print("  sent frames %d to %d delivered, %d frames in the lock episode" % (
        indices[0], indices[-1], len(expected)))
    last_slip = gen.FIRST_FRAME + gen.SLIP_FRAMES - 1
    if indices[0] >= gen.FIRST_FRAME or indices[-1] <= last_slip:
        failures.append("sent frames %d to %d delivered, the slips take frames %d to %d" % (
            indices[0], indices[-1], gen.FIRST_FRAME, last_slip))
    wrong_total = extra_total = missing_total = 0
    for k, (index, mode, symbols) in enumerate(frames):
        flags = np.array([s[0] for s in symbols], dtype=bool)
        wrong = [n for n, (flag, got, sent) in enumerate(symbols) if not flag and got != sent]
        wrong_total += len(wrong)
        if wrong:
            failures.append("sent frame %d: %d unerased data symbols decided wrong, the first at "
                            "position %d" % (index, len(wrong), data[wrong[0]]))
        if index in tail:
            print("  sent frame %d closed by the input stop, its erasures not compared" % index)
            continue
        if k >= len(expected):
            failures.append("sent frame %d has no frame in the item stream" % index)
            continue
        model = expected[k][data]
        extra = np.flatnonzero(flags & ~model)
        missing = np.flatnonzero(model & ~flags)
        extra_total += len(extra)
        missing_total += len(missing)
        line = "  sent frame %2d mode %2d: %3d data symbols erased, %3d by the rules" % (
            index, mode, int(flags.sum()), int(model.sum()))
        if len(extra):
            line += ", %d more from position %d" % (len(extra), data[extra[0]])
            failures.append("sent frame %d: %d data symbols erased beyond the slip erasure rule, "
                            "the first at position %d, %d of %d erased" % (
                                index, len(extra), data[extra[0]], int(flags.sum()), len(flags)))
        if len(missing):
            line += ", %d not erased from position %d" % (len(missing), data[missing[0]])
            failures.append("sent frame %d: %d data symbols that the erasure rules erase left "
                            "unerased, the first at position %d" % (
                                index, len(missing), data[missing[0]]))
        print(line)
    print("  %d frames, %d unerased wrong decisions, %d erasures beyond the rules, %d missing" % (
        len(frames), wrong_total, extra_total, missing_total))
    return frames


def simulator_errors(log):
    """Assertion failures and other simulator errors of a run log, counted by message."""
    found = collections.Counter()
    with open(log) as handle:
        for line in handle:
            match = re.search(r"Assertion failed in (\S+)", line)
            if match:
                found["assertion %s" % match.group(1).rstrip(":").split(".")[-1]] += 1
            elif "%Error" in line or "%Fatal" in line or "TEST FAILED" in line \
                    or "CHECK FAILED" in line:
                found[line.strip()[:160]] += 1
    return found


def check_run(path, lanes, what, failures):
    """Checks of one run. Returns its plan, its marks matched in order to the injections of their
    kind, and the frames with an undecided header."""
    aimed = what != "first"
    fmt = waveform.FrameFormat(**FORMAT)
    ends = gen.block_ends(fmt)
    with open(os.path.join(path, "plan.json")) as handle:
        plan = json.load(handle)
    items = read_probe(os.path.join(path, "probe.txt"))
    stream = on_time_stream(items)
    marks = marks_of(stream, ends)
    print("%s run: %d items in the probe log, %d slip marks in frame sync" % (
        what, len(items), len(marks)), flush=True)
    # The runner has judged the log of the first run already
    for name, count in sorted(simulator_errors(os.path.join(path, "run.log")).items()
                              if aimed else ()):
        print("  %s: %d" % (name, count))
        failures.append("%s run: %s, %d times" % (what, name, count))

    # Match the marks of each kind to the injections in order
    landings = []
    for kind in KINDS:
        planned = [p for p in plan if p["kind"] == kind]
        seen = [m for m in marks if m["kind"] == kind]
        if len(seen) != len(planned):
            failures.append("%s run: %d %s marks for %d injections" % (what, len(seen), kind,
                                                                     len(planned)))
        for injection, mark in zip(planned, seen):
            offset = (mark["pos"] - injection["position"] + fmt.frame_len // 2) % fmt.frame_len \
                - fmt.frame_len // 2
            landings.append(dict(injection, landed=mark["pos"], before=mark["before"],
                                 hit=mark["target"], symbol=injection["frame"] * fmt.frame_len
                                 + injection["position"] + offset))
    landings.sort(key=lambda item: item["clock"])
    for landing in landings:
        aim = ("aimed after the end of %s" % landing["target"]) if landing["target"] else "in data"
        hit = "hit" if landing["hit"] else ""
        print("  %-6s frame %2d, %s, planned at %3d, marked at %3d after %3d %s" % (
            landing["kind"], landing["frame"], aim, landing["position"], landing["landed"],
            landing["before"], hit))

    # Tags of the frame unit, then the frames at the LLR port
    with open(os.path.join(path, "frames_slip.txt")) as handle:
        first_sent = next((int(line.split()[1]) for line in handle if line.startswith("frame")),
                          0)
    undecided = check_tags(stream, marks, first_sent, failures)
    for k, bits in undecided:
        print("  sent frame %d has every symbol of header bits %s tagged, so its header is not "
              "decided and its data are erased" % (first_sent + k, bits))
    check_frames(path, items, stream, lanes, failures)
    return plan, landings, undecided


# Aim

def fit(landings, lanes):
    """Per kind, the constant c of symbol = floor(x + c), where x is the write clock in symbols
    from the first frame: the middle of the widest range of c that explains the most landings of
    the first run."""
    model = {}
    for kind in KINDS:
        own = [(l["clock"] * lanes / gen.SPS - scenario.LEAD_SYMBOLS, l["symbol"])
               for l in landings if l["kind"] == kind]
        if not own:
            continue
        edges = sorted({s - x for x, s in own} | {s + 1 - x for x, s in own})
        best = None
        for low, high in zip(edges, edges[1:]):
            centre = (low + high) / 2
            explained = sum(1 for x, s in own if math.floor(x + centre) == s)
            if best is None or (explained, high - low) > (best[0], best[2] - best[1]):
                best = (explained, low, high)
        explained, low, high = best
        centre = (low + high) / 2
        residuals = collections.Counter(s - math.floor(x + centre) for x, s in own)
        model[kind] = dict(c=centre, width=high - low)
        print("  %s: landing constant %.3f symbols, range %.3f wide, %d of %d landings explained, "
              "residuals %s" % (kind, centre, high - low, explained, len(own),
                                dict(sorted(residuals.items()))), flush=True)
    return model


def hit_chance(kind, clock, target, lanes, model, landings):
    """Chance that a write in a clock marks the target symbol. The earlier landings at the same
    sample phase vote, with the fitted constant as one more vote, because the crossing that
    places the mark can move by a clock from one write to the next. A landing aimed at the same
    block end counts LOCAL_WEIGHT times, because the symbols around it move the mark as well."""
    period, symbols = gen.phase_period(lanes)
    place = clock * lanes / gen.SPS - scenario.LEAD_SYMBOLS + model[kind]["c"]
    margin = min(place - math.floor(place), math.floor(place) + 1 - place)
    prior = 0.0 if math.floor(place) != target else (1.0 if margin >= MIN_MARGIN else 0.5)
    agree = total = 0
    for landing in landings:
        if landing["kind"] != kind or (clock - landing["clock"]) % period:
            continue
        weight = LOCAL_WEIGHT if (landing["target"] is not None
                                  and (target - landing["position"]) % FORMAT["frame_len"] == 0) \
            else 1
        total += weight
        if landing["symbol"] + symbols * (clock - landing["clock"]) // period == target:
            agree += weight
    return (agree + prior) / (total + 1), total


def aim(fmt, lanes, model, landings):
    """Injections of the aimed run: in each third of every slip frame, the block end and kind
    planned least often so far among those that some write clock marks with a good chance, out of
    the block ends that the frame allows, each at its best clock."""
    ends = gen.block_ends(fmt)
    period, _ = gen.phase_period(lanes)
    counts = collections.Counter()
    plan = []
    for frame in range(gen.FIRST_FRAME, gen.FIRST_FRAME + gen.SLIP_FRAMES):
        for third in range(len(THIRDS)):
            options = []
            for name in gen.block_choices(frame, third):
                for kind in KINDS:
                    target = frame * fmt.frame_len + gen.marked_position(kind, ends[name])
                    centre = round((target + 0.5 - model[kind]["c"] + scenario.LEAD_SYMBOLS)
                                   * gen.SPS / lanes)
                    best = max((hit_chance(kind, clock, target, lanes, model, landings), clock)
                               for clock in range(centre - period // 2, centre + period // 2 + 1))
                    (chance, votes), clock = best
                    good = chance >= GOOD_CHANCE
                    options.append((counts[(name, kind)] if good else 99, -chance, -votes, name,
                                    kind, clock, target % fmt.frame_len))
            if not options:
                continue
            _, chance, _, name, kind, clock, position = min(options)
            counts[(name, kind)] += 1
            plan.append(dict(kind=kind, frame=frame, position=position, target=name, clock=clock,
                             chance=round(-chance, 2)))
    plan.sort(key=lambda item: item["clock"])
    for name in ends:
        chances = {kind: [p["chance"] for p in plan if p["target"] == name and p["kind"] == kind]
                   for kind in KINDS}
        print("  %-7s: %d skips and %d inserts aimed, mean chance of a hit %.2f and %.2f" % (
            name, len(chances["skip"]), len(chances["insert"]),
            np.mean(chances["skip"]) if chances["skip"] else 0.0,
            np.mean(chances["insert"]) if chances["insert"] else 0.0))
    return plan


def run_aimed(out, lanes, plan, name):
    """Run the slip section again in a folder of its own with an aimed plan. Returns the folder,
    or None when the run could not be made."""
    command = os.environ.get("PKD_SIM_COMMAND")
    if not command:
        print("TEST FAILED: PKD_SIM_COMMAND is not set, so the aimed run cannot be made")
        return None
    path = os.path.join(out, name)
    os.makedirs(path, exist_ok=True)
    for old in os.listdir(path):
        os.remove(os.path.join(path, old))
    for shared in ("mem.hex", "adc_slip.hex", "expected_slip.txt", "wave.json"):
        os.symlink(os.path.join(os.path.abspath(out), shared), os.path.join(path, shared))
    gen.make_script(path, lanes, plan, waveform.FrameFormat(**FORMAT))
    started = time.time()
    print("%s run in %s" % (name, path), flush=True)
    with open(os.path.join(path, "run.log"), "w") as log:
        try:
            code = subprocess.run(command.split() + ["+verilator+error+limit+%d" % ERROR_LIMIT],
                                  cwd=path, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=AIMED_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            print("TEST FAILED: the %s run timed out after %d s" % (name, AIMED_TIMEOUT))
            return None
    print("%s run ended with code %d after %.0f s" % (name, code, time.time() - started),
          flush=True)
    return path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    fmt = waveform.FrameFormat(**FORMAT)
    failures = []

    # Take the landing constants from the first run
    _, first, _ = check_run(args.out, args.lanes, "first", failures)
    model = fit(first, args.lanes)
    if set(model) != set(KINDS):
        print("TEST FAILED: a kind has no landing in the first run, so no run can be aimed")
        return 1

    # Aim each further run from the landings of the runs before it
    known = list(first)
    aimed = []
    undecided = 0
    for name in AIMED_RUNS:
        if aimed and all(l["hit"] for l in aimed):
            break
        print("%s run:" % name, flush=True)
        plan = aim(fmt, args.lanes, model, known)
        path = run_aimed(args.out, args.lanes, plan, name)
        if path is None:
            return 1
        _, landings, frames = check_run(path, args.lanes, name, failures)
        known += landings
        aimed += landings
        undecided += len(frames)

    # Every kind must land on every class of block end
    hits = collections.Counter((class_of(l["hit"]), l["kind"]) for l in aimed if l["hit"])
    by_end = collections.Counter((l["hit"], l["kind"]) for l in aimed if l["hit"])
    print("landings on the symbol after a block's last position, aimed runs:")
    for name in gen.block_ends(fmt):
        count = collections.Counter(l["kind"] for l in aimed if l["target"] == name)
        print("  %-7s: %d of %d skips and %d of %d inserts" % (
            name, by_end[(name, "skip")], count["skip"], by_end[(name, "insert")],
            count["insert"]))
    for target in CLASSES:
        for kind in KINDS:
            if not hits[(target, kind)]:
                failures.append("no %s landed after the last position of %s" % (
                    kind, "a pilot block" if target == "pilot" else "the " + target))
    if undecided:
        print("note: %d frames of the aimed runs lost their header decision to the timing "
              "erasure of a slip" % undecided)

    for failure in failures:
        print("  %s" % failure)
    if failures:
        print("TEST FAILED: %d checks failed" % len(failures))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
