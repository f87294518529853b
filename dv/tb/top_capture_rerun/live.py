"""Live capture plays of the capture rerun test, each followed by a memory-sourced run or not"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cap_common"))

import caplib  # noqa: E402
import srclib  # noqa: E402
from caplib import capture, chain, dmap, network, waveform  # noqa: E402
from plan import READERS, TIMING, placements, window_of  # noqa: E402

IMAGE = 0x0001_0000
SRC_BASE = 0x000C_0040
K1 = 64
STEP = 32
LEAD = 0
FRAMES = 10
SRC_COUNT = 6

# Plays: ring bytes, capture mode, reader, write timing, ring base offset from a 4 KB boundary,
# the ring offset that answers DECERR from frame 5 on, and a memory-sourced run after the play
# that starts without a commit
PLAYS = {
    "live_stop": [
        dict(size=320, mode=1, reader="fast", timing="mixed"),
        dict(size=384, mode=1, reader="fast", timing="slow_aw", offset=0xF80),
        dict(size=1024, mode=2, reader="fast", timing="slow_aw", error=256, source=True),
        dict(size=640, mode=2, reader="held", timing="mixed", offset=0xFC0, source=True),
    ],
}
RING_AREA = 0x0020_0000
RING_GAP = 0x4000


def fit_wide(setup, seed, frames=6):
    """One-layer network of K1 inputs and STEP outputs fitted on a training waveform."""
    fmt = setup.fmt
    cfg = chain.ChainConfig(lanes=setup.lanes, sps=setup.sps, beta=setup.beta, fmt=fmt,
                            qshift=setup.qshift, k1=K1, lead=LEAD, step=STEP)
    channel = waveform.Channel(esn0_db=22.0, freq=1.0e-4, phase=0.4)
    wave = waveform.generate(fmt, [n % 4 for n in range(frames)], setup.sps, setup.beta, seed,
                             channel=channel, symbol_ppm=40.0, timing_offset=0.2)
    wave["period"] = setup.sps / (1.0 + 40e-6)
    wave["timing_offset"] = 0.2
    model = chain.run(wave, cfg)
    keep = model["complete"].copy()
    keep[:fmt.frame_len // STEP] = False
    inputs = model["windows"][keep]
    targets = chain.training_targets(wave, cfg)[keep]
    power = float(np.mean(np.abs(inputs) ** 2))
    return network.linear_network(inputs, targets, ridge=1e-2), power


def record_length(mode):
    return capture.record_length(K1 if mode == capture.MODE_INPUT else STEP)


def generate(args):
    """Write the memory, ADC, script and expected files of a case of live plays."""
    lanes = args.lanes
    fmt = waveform.FrameFormat(**caplib.LIVE_FORMAT)
    setup = caplib.Setup(lanes, caplib.LIVE_SPS, fmt)
    plays = PLAYS[args.case]

    # Fit the network and write the memory, the stream and the ADC file
    print("gen: fitting a network of %d inputs and %d outputs" % (K1, STEP), flush=True)
    net, power = fit_wide(setup, args.seed + 100)
    rng = np.random.default_rng(args.seed * 53 + lanes)
    samples = [complex(v) for v in srclib.stream(rng, SRC_COUNT, K1, STEP, level=int(
        np.sqrt(power / 2) * 1.2))]
    caplib.write_memory(args.out, [(IMAGE, net)], [(SRC_BASE, capture.stream_beats(samples))])
    modes = [n % 4 for n in range(FRAMES)]
    channel = waveform.Channel(esn0_db=28.0, freq=1.0e-4, phase=0.4)
    wave = waveform.generate(fmt, modes, caplib.LIVE_SPS, 0.25, args.seed, channel=channel,
                             symbol_ppm=40.0, timing_offset=0.3)
    clocks = waveform.write_adc(os.path.join(args.out, "adc.hex"), wave["adc_i"], wave["adc_q"],
                                lanes)
    frame_clocks = fmt.frame_len * caplib.LIVE_SPS / lanes
    lead_clocks = wave["lead_symbols"] * caplib.LIVE_SPS / lanes
    pwr_lo, pwr_hi = max(1, int(power / 16)), min(0xFFFF, int(power * 16))
    print("gen: %d frames, %d ADC clocks per play, %d plays" % (FRAMES, clocks, len(plays)),
          flush=True)

    # Commit the chain and the geometry, and load the network into both banks
    s = caplib.Script()
    s.add("memory", "mem.hex")
    caplib.configure_chain(s, setup)
    s.seq("QSHIFT", setup.qshift)
    s.seq("PWR_LO", pwr_lo)
    s.seq("PWR_HI", pwr_hi)
    s.seq("K1", K1)
    s.seq("LEAD", LEAD)
    s.seq("STEP", STEP)
    s.spad("CAP_MODE", capture.MODE_OFF)
    s.commit(caplib.SEQ)
    s.expect(caplib.A_CST, 0, 0x000FFF00, "geometry_commit")
    s.write(caplib.A_SEQ_CTL, 0x0)
    s.add("load", "%x" % IMAGE, 0, caplib.LOAD_OK)
    s.add("load", "%x" % IMAGE, 1, caplib.LOAD_OK)
    s.add("backpressure", 100, 512)

    # Play the file once for each ring, with a SEQ commit before it
    for index, play in enumerate(plays):
        name = "p%d" % index
        play["name"] = name
        base = RING_AREA + index * RING_GAP + play.get("offset", 0)
        play["ring"] = (base, play["size"])
        play["length"] = record_length(play["mode"])
        s.say("run %s begin" % name)
        s.add("capture_hold", 1)
        s.spad("CAP_BASE", base)
        s.spad("CAP_SIZE", play["size"])
        s.spad("CAP_MODE", play["mode"])
        s.spad("SRC_BASE", SRC_BASE)
        s.spad("SRC_COUNT", SRC_COUNT)
        s.write(caplib.A_CAP_RD, 0)
        s.commit(caplib.SEQ)
        s.expect(caplib.A_CST, 0, 0x000FFF00, "commit_" + name)
        aw, w, bmin, bmax, early = TIMING[play["timing"]]
        s.add("memtiming", 12, 85, w)
        s.add("writetiming", aw, w, bmin, bmax, early)
        poll, _, held = READERS[play["reader"]]
        s.add("poll", poll)
        s.counters(name + "_before")
        s.add("capture", "%x" % base, "%x" % play["size"], "%x" % play["length"])
        s.add("capture_hold", 1 if held else 0)
        s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
        s.add("play", "adc.hex")
        if "error" in play:
            # The bench counts ADC clocks over every play
            clock = int(index * clocks + lead_clocks + 5 * frame_clocks)
            s.at(clock, name + "_error")
            address = base + play["error"]
            s.add("error", "%x" % address, "%x" % (address + play["length"] - 1), 3)
        s.add("drain", 20000)
        s.add("serve")
        s.read(caplib.A_SPAD_STATUS, name + "_status")
        s.read(caplib.A_IRQ_STATUS, name + "_irq")
        s.read(caplib.A_CAP_PTR, name + "_ptr")
        s.read(caplib.A_CAP_SEQ, name + "_seq")
        s.counters(name)
        s.add("memstats", name)
        s.add("wait_bit", "%04x" % caplib.A_SEQ_STATUS, 0, 1, 200000, name + "_idle")
        s.add("clear_errors")
        s.say("run %s end" % name)
        # Start a memory-sourced run on the ring that the play left, and free the reader later
        if play.get("source"):
            src = "%s_src" % name
            s.say("run %s begin" % src)
            s.counters(src + "_before")
            s.read(caplib.A_CAP_PTR, src + "_ptr0")
            s.read(caplib.A_CAP_SEQ, src + "_seq0")
            s.write(caplib.A_IRQ_STATUS, 0xFFFFFFFF)
            s.write(caplib.A_SRC_START, 1)
            s.read(caplib.A_SPAD_STATUS, src + "_started")
            s.add("poll", 32)
            s.add("wait", 5000)
            s.read(caplib.A_CAP_PTR, src + "_ptr_held")
            s.counters(src + "_held")
            s.add("capture_hold", 0)
            s.add("wait_bit_soft", "%04x" % caplib.A_SPAD_STATUS, srclib.BIT_SRC_BUSY, 0, 60000,
                  src + "_end")
            s.add("serve")
            s.add("wait", 1500)
            s.add("serve")
            s.read(caplib.A_SPAD_STATUS, src + "_status")
            s.read(caplib.A_IRQ_STATUS, src + "_irq")
            s.read(caplib.A_CAP_PTR, src + "_ptr")
            s.read(caplib.A_CAP_SEQ, src + "_seq")
            s.read(caplib.A_SEQ_STATUS, src + "_seq_status")
            s.counters(src)
            s.say("run %s end" % src)
            s.add("require", "%04x" % caplib.A_SPAD_STATUS, "%08x" % (1 << srclib.BIT_SRC_BUSY),
                  "0", src + "_ended")
    s.say("all runs done")
    expected = {"case": args.case, "live": True, "lanes": lanes, "plays": plays, "net": net,
                "samples": samples, "sent": caplib.sent_labels(fmt, wave), "page": setup.page}
    srclib.save(args.out, s, expected)
    return 0


def frames_between(trace, lanes, begin, end):
    beats = sorted(b for b in trace["beats"] + trace["tails"] if begin <= b[0] <= end)
    frames, faults = caplib.llr_frames({"beats": beats}, lanes)
    return frames, faults


def compare_symbols(chk, name, records, frames, outputs_of, page, per_frame, layout):
    """Signs of the port's LLRs against the demapped symbols of every record written."""
    data_index = np.cumsum(layout == waveform.TYPE_DATA) - 1
    compared = 0
    for record in records:
        frame_index, window = divmod(record.sequence, per_frame)
        if frame_index >= len(frames):
            chk.error("%s record %d: frame %d of the play is not on the port"
                      % (name, record.sequence, frame_index))
            continue
        frame = frames[frame_index]
        modulation = dmap.modulation_of_mode(page, frame["mode"])
        values = outputs_of(record)
        for j in range(STEP):
            position = STEP * window + j
            if layout[position] != waveform.TYPE_DATA:
                continue
            slot = int(data_index[position])
            if frame["erased"][slot]:
                continue
            value = values[j]
            llrs, _ = dmap.demap(int(value.real), int(value.imag), page, modulation, 1)
            word = frame["words"][slot]
            for k in range(dmap.MOD_BITS[modulation]):
                got = (word >> (6 * k)) & 63
                got = got - 64 if got >= 32 else got
                if got and llrs[k] and (got > 0) != (llrs[k] > 0):
                    chk.error("%s record %d symbol %d: LLR %d of bit %d, the record's symbol "
                              "gives %d" % (name, record.sequence, j, got, k, llrs[k]))
            compared += 1
    return compared


def check_stream(chk, exp, trace, play, begin, end, offered):
    """Frames of a play on the LLR port, which capture must leave whole and decodable."""
    name, mode = play["name"], play["mode"]
    lanes = exp["lanes"]
    layout = waveform.FrameFormat(**caplib.LIVE_FORMAT).layout()
    per_frame = len(layout) // STEP
    data = int(np.count_nonzero(layout == waveform.TYPE_DATA))
    frames, faults = frames_between(trace, lanes, begin, end)
    for fault in faults[:10]:
        chk.error("%s LLR stream: %s" % (name, fault))
    for frame in frames:
        if len(frame["words"]) != data:
            chk.error("%s: frame at clock %d has %d data symbols, not %d"
                      % (name, frame["clock"], len(frame["words"]), data))

    # Allow more wrong bits than a trained network gives, because the one-layer fit is only
    # there to make the stream decodable
    errors, bits = caplib.hard_decisions(frames, exp["sent"])
    if len(frames) < 3 or bits == 0 or errors > 5e-3 * bits:
        chk.error("%s: %d frames, %d of %d hard-decision bits wrong"
                  % (name, len(frames), errors, bits))

    # Input windows still waiting for the store at the restart after the input stop are not
    # offered, so in input mode the last frame may lack some
    if mode == capture.MODE_OUTPUT:
        chk.expect(offered, per_frame * len(frames), name + " CAP_SEQ against the frames")
    elif not per_frame * (len(frames) - 1) <= offered <= per_frame * len(frames):
        chk.error("%s: CAP_SEQ %d against %d frames of %d windows"
                  % (name, offered, len(frames), per_frame))
    return frames, errors, bits


def check_play(chk, exp, trace, play, ring):
    """Check one live play and the memory-sourced run after it."""
    name = play["name"]
    begin, end = window_of(trace, name)
    if end is None:
        chk.error("%s: the script ended before the play was read" % name)
        return False
    size, length, mode = play["size"], play["length"], play["mode"]
    before, after = trace["counters"][name + "_before"], trace["counters"][name]
    deltas = {key: after[key] - before[key] for key in after}
    offered = srclib.value(trace, name + "_seq")
    status = srclib.value(trace, name + "_status")
    irq = srclib.value(trace, name + "_irq")
    frames, errors, bits = check_stream(chk, exp, trace, play, begin, end, offered)
    chk.expect(deltas["OVERFLOW_SEG"], 0, name + " OVERFLOW_SEG")
    chk.expect(deltas["FRAME_DROP"], 0, name + " FRAME_DROP")

    # Compare the bursts with records placed one after the other from offset 0
    seen = [(address, beats + 1) for clock, _, address, beats in trace["bursts"]
            if begin <= clock <= end]
    pos = placements(size, length, len(seen) + 1, 0)
    want = []
    started = 0
    while len(want) < len(seen):
        want += capture.record_bursts(play["ring"][0] + pos[started], length)
        started += 1
    if want != seen:
        chk.error("%s: write bursts are not records placed one after the other: %s"
                  % (name, [(hex(a), n) for a, n in seen[:8]]))

    # Count every window offered as written, dropped or failed, one burst to a record
    err = deltas["CAP_ERR"]
    written = deltas["CAP_WRITTEN"]
    if "error" in play:
        if err == 0:
            chk.error("%s: no error response" % name)
        chk.expect((status >> srclib.BIT_CAP_STOPPED) & 1, 1, name + " CAP_STOPPED")
        chk.expect((irq >> caplib.IRQ["CAP_ERR"]) & 1, 1, name + " CAP_ERR interrupt")
    else:
        chk.expect(err, 0, name + " CAP_ERR")
        chk.expect(started, written, name + " records started")
        chk.expect((status >> srclib.BIT_CAP_STOPPED) & 1, 0, name + " CAP_STOPPED")
    chk.expect(written + deltas["CAP_DROP"] + err, offered,
               name + " CAP_WRITTEN + CAP_DROP + CAP_ERR against CAP_SEQ")
    if size < 2 * length:
        chk.expect(written, 0, name + " records in a ring under two records")
        chk.expect(len(seen), 0, name + " write bursts in a ring under two records")
    want_ptr = 0 if written == 0 else (pos[written - 1] + length) % size
    chk.expect(srclib.value(trace, name + "_ptr"), want_ptr, name + " CAP_PTR")

    # Check the places, numbers and symbols of the records read
    per_frame = caplib.LIVE_FORMAT["frame_len"] // STEP
    records = caplib.parse_records(ring["raw"], K1 if mode == capture.MODE_INPUT else STEP)
    live_records = [r for r in records if r.sequence < offered]
    chk.expect(len(live_records), written, name + " records read")
    caplib.check_sequence(chk, live_records, name)
    for n, record in enumerate(live_records):
        if record.offset != pos[n]:
            chk.error("%s record %d at offset %d, placed at %d"
                      % (name, record.sequence, record.offset, pos[n]))
        if record.mode != mode or record.bank != 0:
            chk.error("%s record %d: mode %d bank %d"
                      % (name, record.sequence, record.mode, record.bank))
        if record.window != record.sequence % per_frame:
            chk.error("%s record %d: window index %d, expected %d"
                      % (name, record.sequence, record.window, record.sequence % per_frame))
    for a, b in zip(live_records, live_records[1:]):
        if b.frame - a.frame != b.sequence // per_frame - a.sequence // per_frame:
            chk.error("%s records %d and %d: frames %d and %d"
                      % (name, a.sequence, b.sequence, a.frame, b.frame))

    def outputs_of(record):
        if mode == capture.MODE_OUTPUT:
            return record.values
        return network.forward(exp["net"], np.array([record.values]))[0]

    layout = waveform.FrameFormat(**caplib.LIVE_FORMAT).layout()
    compared = compare_symbols(chk, name, [r for r in live_records if not r.erased], frames,
                               outputs_of, exp["page"], per_frame, layout)
    print("check: %s: ring %d, records of %d, mode %d: %d frames, CAP_SEQ %d, CAP_WRITTEN +%d, "
          "CAP_DROP +%d, CAP_ERR +%d, %d bursts, %d records read, %d symbols compared with the "
          "port, %d of %d bits wrong"
          % (name, size, length, mode, len(frames), offered, written, deltas["CAP_DROP"], err,
             len(seen), len(live_records), compared, errors, bits), flush=True)
    if play.get("source"):
        check_source(chk, exp, trace, play, offered, records)
    return True


def check(args):
    """Check every play of a case from its trace, and return the exit code."""
    exp, trace = srclib.load(args.out)
    chk = caplib.Checker()
    if trace["end"] is None:
        chk.error("the trace has no end mark")
    srclib.check_reader(chk, trace)
    rings = caplib.split_rings(trace)
    for index, play in enumerate(exp["plays"]):
        if index >= len(rings) or not check_play(chk, exp, trace, play, rings[index]):
            chk.error("%s: not played to its end" % play["name"])
            break
    if srclib.ended_early(trace):
        chk.error("the script ended at %s" % srclib.ended_early(trace))
    return chk.finish("live capture rerun %s" % args.case)


def check_source(chk, exp, trace, play, offered, records):
    """A memory-sourced run started without a commit on the ring of the live play before it."""
    src = play["name"] + "_src"
    size, length = play["size"], play["length"]
    begin, end = window_of(trace, src)
    status = srclib.value(trace, src + "_status")
    wait = srclib.waited(trace, src + "_end")
    if end is None or status is None or wait is None:
        chk.error("%s: the script ended before the run was read" % src)
        return
    if not wait[0]:
        chk.error("%s: SRC_BUSY still high after %d clocks, SPAD_STAT %s"
                  % (src, wait[1], srclib.status_text(status)))
        return
    beats = [b for b in trace["beats"] + trace["tails"] if begin <= b[0] <= end]
    chk.expect(len(beats), 0, src + " LLR beats")
    irq = srclib.value(trace, src + "_irq")
    chk.expect((status >> srclib.SRC_RESULT_LSB) & 3, capture.SRC_DONE, src + " SRC_RESULT")
    chk.expect((irq >> caplib.IRQ["SRC_DONE"]) & 1, 1, src + " SRC_DONE interrupt")
    chk.expect(srclib.value(trace, src + "_seq_status") & 1, 1, src + " sequencer IDLE")
    ptr0 = srclib.value(trace, src + "_ptr0")
    seq0 = srclib.value(trace, src + "_seq0")
    chk.expect(seq0, offered, src + " CAP_SEQ at the start")
    delta = {key: srclib.counter_delta(trace, src, src + "_before", key)
             for key in ("CAP_WRITTEN", "CAP_DROP", "CAP_ERR", "SRC_ERR")}
    chk.expect(srclib.value(trace, src + "_seq"), offered + SRC_COUNT, src + " CAP_SEQ")
    seen = [(address, n + 1) for clock, _, address, n in trace["bursts"] if begin <= clock <= end]
    if "error" in play:
        # Capture stays stopped after the live write error, so the run drops every record
        chk.expect(delta, {"CAP_WRITTEN": 0, "CAP_DROP": SRC_COUNT, "CAP_ERR": 0, "SRC_ERR": 0},
                   src + " counters")
        chk.expect(len(seen), 0, src + " write bursts")
        chk.expect((status >> srclib.BIT_CAP_STOPPED) & 1, 1, src + " CAP_STOPPED")
        chk.expect(srclib.value(trace, src + "_ptr"), ptr0, src + " CAP_PTR")
        print("check: %s: capture stopped, %d records dropped" % (src, delta["CAP_DROP"]),
              flush=True)
        return
    chk.expect(delta, {"CAP_WRITTEN": SRC_COUNT, "CAP_DROP": 0, "CAP_ERR": 0, "SRC_ERR": 0},
               src + " counters")

    # Check that while the reader holds CAP_RD at 0 the run writes what still fits
    model = capture.Ring(size, length)
    model.position = ptr0
    fit = 0
    while fit < SRC_COUNT and model.offer(0)[1] is not None:
        fit += 1
    held = srclib.counter_delta(trace, src + "_held", src + "_before", "CAP_WRITTEN")
    print("check: %s: live run left CAP_PTR %d, %d of %d records fit with the reader held, %d "
          "written" % (src, ptr0, fit, SRC_COUNT, held), flush=True)
    chk.expect(held, fit, src + " records written while the reader is held")
    src_pos = placements(size, length, SRC_COUNT, ptr0)
    chk.expect(srclib.value(trace, src + "_ptr"), (src_pos[-1] + length) % size, src + " CAP_PTR")
    want = [b for p in src_pos for b in capture.record_bursts(play["ring"][0] + p, length)]
    chk.expect(seen, want, src + " write bursts")

    # Check that the records continue the sequence numbers and equal the model's
    windows = capture.source_windows(exp["samples"], SRC_COUNT, K1, STEP)
    outputs = network.forward(exp["net"], np.array(windows))
    got = {r.sequence - offered: r for r in records if r.sequence >= offered}
    chk.expect(sorted(got), list(range(SRC_COUNT)), src + " windows read")
    for w, record in got.items():
        if w >= SRC_COUNT:
            continue
        if record.offset != src_pos[w]:
            chk.error("%s window %d at offset %d, placed at %d" % (src, w, record.offset,
                                                                  src_pos[w]))
        want = capture.output_record(offered + w, 0, w, 0, [complex(v) for v in outputs[w]],
                                     [False] * STEP)
        if record.raw != want.pack():
            chk.error("%s window %d: record differs from the model" % (src, w))
    print("check: %s: %d records read and compared with the model" % (src, len(got)), flush=True)
