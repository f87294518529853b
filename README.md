# Puku-DEMOD

Puku-DEMOD is a wideband satellite forward-link demodulator with an INT8 neural equalizer, delivered as
Verilog-2005 RTL for one 320 MHz clock on ASAP7. It takes a 4-lane (large build) or 1-lane (small build)
12-bit complex ADC bus and delivers soft decisions on an AXI4-Stream LLR port, configured over AXI4-Lite and
loading its weights and capturing windows through a 128-bit AXI4 manager.

```
ADC -> fe -> dec -> mf -> str -> fsc -> seq ==> mxe -> pp -> dmap -> LLR stream
                                         ^        ^      |
                                         +- spad -+------+   (weights, windows, hidden layers, output)
                                            |
                                  AXI4 manager (loader, capture)      regs <- AXI4-Lite
```

| Unit | Module | Features |
|---|---|---|
| Front end | `pkd_fe` | DC removal, IQ gain and phase correction and AGC by loops that can be frozen, read and overwritten; clip, impulse and dropout detection with guarded blanking and erasure tags; loops hold on tagged samples, DC and IQ loops also over the frame's reference symbols while locked, and the AGC relearns its estimate when tagging lasts past a programmed time; input-idle timeout |
| Decimation | `pkd_dec` | Four fixed shift-and-add halfband stages, 0 to 4 enabled at run time, first stage polyphase at `LANES` samples per clock, tags widened over each stage's span |
| Matched filter | `pkd_mf` | Overlap-save RRC filter through the 8 x 32 mixed-radix transform with 2 x `LANES` paths, three-multiply complex multipliers, shift-and-add constant twiddles, two-page coefficient store, tag delay and widening, input-idle flag passed on behind the output of the blocks completed before a stop |
| Timing recovery | `pkd_str` | NCO with at most one strobe per input sample, cubic Farrow interpolator per lane, Gardner detector and PI loop with acquisition and tracking gains, Gardner-based lock detector, skip and insert marking on complete on-time and midpoint pairs, erasure of symbols whose timing phase lies near the half-symbol point |
| Frame sync and carrier | `pkd_fsc` | Differential unique-word correlator with N-frame confirmation, up to four backup candidates with a pilot test and a measurement of the oldest backup's next unique word at its own coarse frequency, the frame in which lock is declared taken tentatively from its start and delivered, flywheel and loss of lock (also at every fall of timing lock), coarse and fine frequency estimates, header majority vote, per-frame descriptors with pending bits and whole-frame drop when none is free, pilot-aided phase and frequency loop with a rotator per lane, cycle-slip detection, pilot SNR, hold of the front-end DC and IQ loops over the unique word, header and pilots, carrier trust test at every unique word, carrier check of the data segments at every unique word and pilot block (off past the pilot-period limit, `SEG_OFF`), loss of lock when the input stops |
| Inference sequencer | `pkd_seq` | Pairing that forms one symbol from every on-time item, slip repair, INT8 quantization, frame-aligned windows, four-bank window store with tile reads, batches in two slots with alternating layer jobs, per-window bank choice with fallback on input power and per-bank decision distance, mixed batches and the fill-mark rule, swap refusal, bypass of windows with no usable bank, erasure reach, overflow at segment granularity, loss-of-lock completion, episodes begun on a tentative frame held until lock and abandoned whole otherwise, idle only once the last beat has left for the demapper, input capture and memory-sourced windows |
| Matrix engine | `pkd_mxe` | `ROWS` x `COLS` output-stationary array of three-multiply INT8 complex MACs with 32-bit accumulators and shadows, register-pipelined broadcast, shift-chain drain |
| Post-processing | `pkd_pp` | Per-row bias and scale, round-half-to-even requantization with saturation, split-complex ReLU or 64-entry table, hidden buffers, the two-batch output buffer with per-bank column writes for mixed batches |
| Scratchpad and loader | `pkd_spad` | Two weight banks with bank parameters, loader with INCR bursts that never cross 4 KB and four reads outstanding, read-error abort, image checks, exclusive bank ownership; capture of input windows or output symbols to a memory ring (a ring shorter than two records drops every record), memory-sourced runs that end once their last window has left the output buffer |
| Soft demapper | `pkd_dmap` | Max-log LLRs for QPSK, 8PSK, 16APSK and 32APSK from register radii, phases and labels in two pages chosen by the frame descriptor, per-bank noise variance from pilots with a table reciprocal, per-window decision-distance reports, erasures, a segment delay buffer (1,024 beats small, 512 large) that holds data until its segment's carrier is judged, packing into AXI4-Stream beats |
| Registers and statistics | `pkd_regs` | AXI4-Lite with one write and one read per clock, shadowed configuration in three commit groups with rule checks and refusal, 29 saturating counters and 18 sticky interrupts with enables fed straight from the units' event ports, generated C header |

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, shared localparams in `rtl/include/`, file lists `pkd_large.f` and `pkd_small.f` |
| `dv/` | Reference model (`dv/model/pkd_model`), testbenches (`dv/tb/<test>/`), bound checkers (`dv/checkers/`), formal harnesses (`dv/formal/`), cover modules, exclusions and coverage report (`dv/coverage/`), mutant table and runner (`dv/mutants/`), gate-level reset bench (`dv/gls/`), test inputs (`dv/tests/cases/`), test runner |
| `doc/` | `interface.rst` (ports, streams, registers), `design.rst` (microarchitecture), `design_review.rst`, `verification.rst`, `synthesis.rst` |
| `sw/` | C register header `pkd_regs.h` and its generator |
| `syn/` | Elaboration script, synthesis and layout configurations, constraints, timing and corner scripts, report readers |
| `mk/` | Make fragments for `make coverage`, `make formal`, `make mutants`, and the flows outside CI (`make synth`, `make pnr`, `make gls`, `make train`) |

## Running the checks

The test command is

```
make lint elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds, and `make elab` has Yosys elaborate both builds
and refuse any latch, combinational loop, undriven or multiply driven net, and any cell in `pkd_top` other
than the unit instances and the reset synchronizer. `make test` builds and runs every
self-checking test in `dv/tb/` in both builds on fixed seeds, one run per core, and `make coverage` runs the
same tests with Verilator line and user coverage, prints the same tally and then checks line and branch
coverage of every unit against 90% and every cover point of the test plan (`doc/verification.rst`). Runs of
tests that share a bench, sources and build share one compiled model, a test with `cases` in its `test.cfg`
runs each case as a run of its own, and `cxx_opt` builds a long simulation's C++ optimized. A test with a
`known_issue` line also gives its expected failure in `known_failure` lines (the step, optionally the build,
and a pattern for each message). Its run counts as known only when it fails in that step with exactly those
messages, and any other failure or a pass counts as failed (`doc/verification.rst`). A simulation that
prints a simulator error line fails even when it goes on to print `TEST PASSED`.
`python3 dv/run_tests.py NAME` runs one test, and `PKD_BUILD_DIR` moves its build folder. `make formal`
runs every SymbiYosys proof of `dv/formal/`, and `make mutants` plants the 30 one-line faults of
`dv/mutants/mutants.tsv` in copies of the tree and runs each against its test. The tools are Verilator 5.052
with `verilator_coverage`, ccache, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla and yices, eqy,
and Python 3 with NumPy, SciPy, onnx and onnxruntime (`dv/requirements.txt`). `bash .ci/run` installs ccache
and the Python packages when they are missing and runs `make lint elab` beside `make coverage`, then
`make formal` and `make mutants`. On a clean clone with an empty `HOME` and 8 cores, with a layout on
2 cores and two syntheses beside it, it took 33 min 53 s, of which the tests of `make coverage` took
1,760 s for 572 runs on 203 compiled models.

The top-level tests run the whole chain from ADC vectors to the LLR port with the AXI4 memory and FEC models,
random `tready` backpressure and AXI4-Lite scripts: `top_e2e` (network load with errors, reset under traffic),
`top_e2e_seeds` (the same on three further seeds from random initial state), `top_rate` (sustained rate,
modulations, page change), `top_range` (symbol rates), `top_corner` (2 samples per symbol, slips at window
boundaries and at 2.13 samples per symbol), `top_slip_block_end` (slips after the last position of the
unique word, the header and the pilot blocks), `top_stall` (a 20,000-clock stall), `top_recovery` (dropout and
clipping burst), `top_idle` (input stops shorter and longer than the idle timeout), `top_step2` (window step
2 at the top rate), `top_stall_long` (an output stall longer than the window record queue), `top_latency` (chain latencies, the flushed frame's last symbols), `top_rate_hold` (`tready` holds in the small build), `top_hold` (the front-end loop hold at every decimation), `top_car_step` (carrier steps mid-frame), `top_regs` and `top_user_regs` (register map, commit rules, counters, interrupts and LLR
beats, written from the interface specification), `top_agc_step`, `top_freq`, `top_fallback`,
`top_capture`, `top_capture_in`, `top_capture_page`, `top_capture_src`, `top_capture_src_k1_4`
(memory-sourced run at `K1` 4, `STEP` 2, `BATCH` 1), `top_capture_ring` (capture rings too small for two
records), `top_capture_werr` (a capture write error in a memory-sourced run), `top_capture_early` (capture
write data before the address), `top_restart` (`RESTART` of timing recovery in frame lock),
`top_restart_offset` (`RESTART` at about 420 ppm, every unerased wrong decision counted),
`top_restart_states` (`RESTART` before timing lock, in a tentative frame, twice, under an LLR hold and
during an input stop), `top_recovery_uw` (recovery at the reset frame-sync settings, unique words of 32 to
128 symbols), `top_recovery_lock` (the lock frame after dropouts, clipping bursts and input stops at other
rates, unique words, `CONFIRM_N` and `IDLE_TIMEOUT` values), `top_recovery_pilots` (recovery and the
lock frame with one or two complete pilot blocks a frame), `top_freq_pilots` and `top_freq_pilots_one8b`
(the loop frequency from the lock on at 10 dB with those layouts, and the unerased decisions of every
acquisition), `top_relock_word` (`RELOCK` in each clock around the judgement of a unique word in lock),
`top_recovery_late_backup`, `top_recovery_late_backup_few` and
`top_recovery_late_backup_far` (false unique-word candidates that are rejected only at their check, just
before the next frame of the first clean word after a dropout), `top_freq_late_backup`,
`top_freq_late_backup_one` and `top_freq_late_backup_p0` (the loop frequency from the lock on at 10 dB after such a late switch to the
backup), `top_idle_flush_short` (input stops at
`IDLE_TIMEOUT` 1 and 4, the flushed frame against the exact flush rule), `top_capture_after_live` (a memory-sourced run started as soon as the sequencer reads
idle after a live episode whose last beats are held back), `top_capture_rerun` (capture runs on full,
stopped and barely large rings, write errors on records split at 4 KB, live input rings),
`top_capture_src_sweep` (memory-sourced runs at the corners of the SEQ geometry, multi-layer networks with
hidden widths 1 to 32, bank switches between runs), `top_load_wait_narrow` (a bank load during a run of
networks with a one-output hidden layer, within the wait bound of 358 clocks) and `top_eq_gain`. Every vector file
ends with the ADC stopped, so every top-level test also sees the input-idle flush of its last frame, which the
benches check (`doc/verification.rst`).

Outside CI, `make synth` runs the OpenROAD flow's synthesis and an OpenSTA timing run on each unit of both
builds, `make pnr` lays out units through the whole flow one run at a time, each under 40,000 cells,
`make pnr-synth` runs only the synthesis step of each layout run and checks its cells against the limit,
`make pnr-report` prints their figures, `make gls-netlist` and `make gls` build the small build's gate-level
top (engine at 8 x 2) and check its reset from unknown state in Icarus, `make gls-reset-rtl` runs the same
reset check on the RTL, and `make gls-test-rtl` and `make gls-test-unit-<unit>` run a short top-level test
on the RTL at 8 x 2 and with one unit's netlist in the RTL top (`doc/synthesis.rst`). `make train` retrains the equalizer whose bank images are
committed in `dv/tests/cases/equalizer/`.

## Measured results

Every figure below was measured by `make test` (or the same runs in `make coverage`) in the named test, on
both builds unless the row says otherwise, except the rows that name another make target. Synthesis,
timing and layout figures are in `doc/synthesis.rst` (`make synth`, `make pnr`).

| Figure | Target | Measured | Test |
|---|---|---|---|
| Sustained rate, large build, 600 Mbaud 32APSK, 40,960 symbols after lock, `tready` low on 11.6% (large) and 10.2% (small) of clocks in random runs up to 512 | no overflow, no erasure, every symbol in order | no overflow, no erased symbol, 0 of 192,300 bits wrong, 1.644 data symbols per clock, peak window-store fill 2,048 of 4,096 T/2 samples, engine busy 0.819 of the reference schedule | `top_rate` |
| Sustained rate, small build, 150 Mbaud 32APSK, same stimulus | same | no overflow, no erased symbol, 0 of 192,840 bits wrong, 0.412 data symbols per clock, peak fill 256 of 1,024, engine busy 0.820 | `top_rate` |
| QPSK to 32APSK by header mode with register radii and labels, mode table and constellation committed between frames under backpressure (DR-9) | old frames keep the old page | 0 of 22,892 bits wrong | `top_rate` |
| Symbol rates: large 10, 30, 60, 150, 600 Mbaud, small 10, 20, 150 Mbaud | lock and clean frames | every rate locks and delivers clean frames | `top_range` |
| 20,000-clock `tready` stall at 600 Mbaud, 1,024-symbol frames (large) | stored frames keep their modes, order kept | 0 of 71,940 bits wrong, 32 frames dropped whole and counted in `FRAME_DROP`, 14 frames erased | `top_stall` |
| Recovery after a 2,000-symbol dropout and after a 2,000-symbol full-scale clipping burst, 32APSK at 600 and 150 Mbaud | frame lock and valid LLRs within 4 frames of clean input (the first frame without erasure starts within 4 frame lengths of the first clean ADC sample), every affected symbol flagged | first clean frame, the frame in which lock is declared, 3 frames after the frame in which each event ends, every affected symbol erased | `top_recovery` |
| Recovery at the reset frame-sync settings, unique words of 32, 64 and 128 symbols, 2,000-symbol dropout ending 35 ADC samples before a frame start, and four input stops past `IDLE_TIMEOUT` at 2.22 and 2.71 samples per symbol | first frame without erasure within 4 frame lengths of the first clean ADC sample | 3.01 to 3.03 frame lengths after the dropout, 1.98 to 3.45 after the stops | `top_recovery_uw` |
| Frame in which lock is declared, frame unit in front of the sequencer, 32 and 128-symbol unique words at 0.9 and 0.3 T/2 items per clock, with the deciding unique word removed, and with a skip or an insert on the lock frame's first symbol and slips next to later frame starts | the lock frame reaches the output, a given-up frame leaves nothing, every frame delivered or given back | lock frame first out in every scenario of both builds, whole and in order, the given-up frame reported once as not taken, no descriptor entry left held, frames in flight per page back to 0 and both FRAME commits applied | `fsc_seq_lock`, `seq_lock_idle` |
| SEQ commit requested in each clock from 6 before to 2 after the clock in which the first symbol of a frame in lock forms, and 6 after | the frame delivered whole or reported once as not taken, as the reference gives either | as the reference in 10 runs of both builds, the frame kept out with the commit from 1 clock before to 2 after and taken otherwise | `seq_commit_start` |
| SEQ commit requested 3, 4 and 5 clocks after the clock in which the first symbol of a frame in lock forms, so that it reaches the sequencer in the clock in which the episode starts or in one of the two after | the frame reported once as not taken and nothing of it delivered | as the reference of the episode from the next frame in 3 runs of both builds, the frame reported once | `seq_commit_race` |
| Skips and inserts on and next to a frame's first symbol, in a tentative frame, in lock, while the sequencer drains after a loss of lock and after a frame it dropped for lack of room | every frame that starts in lock or tentatively delivered whole or reported once as not taken | as the reference in 5 scenarios of both builds, the 3 frames started while draining reported, 5 frames dropped and reported and the next one taken | `seq_skip_start` |
| `RESTART` of timing recovery in frame lock, 2.6 (small) and 2.5 to 3.2 (large) samples per symbol, 200 to 450 ppm, QPSK and 32APSK at 40 dB, four seeds | every frame of D data symbols with `tlast` on its last beat, no symbol misplaced, no unerased wrong decision | frame lock left at the fall of timing lock, every frame of 436 symbols in place, 0 unerased wrong decisions, first clean frame 7 to 8 frames after the frame of the restart | `top_restart` |
| `RESTART` before timing lock, in the tentative frame, twice, 1,000 symbols into the reacquisition, under a `tready` hold, during an input stop, and in 1,024-symbol frames with four modulations, 2.13 to 4.0 samples per symbol, up to 400 ppm | every frame of D symbols in order, the open frame delivered, no unerased wrong decision around the restart, a clean frame within `CONFIRM_N` + 1 frames of the first unique word after timing lock | as required in all 7 cases of both builds, timing lock back 2,067 to 2,716 symbols after the restart | `top_restart_states` |
| Lock frame after dropouts, clipping bursts and input stops ending 40 symbols before to 240 after a frame start, unique words of 32 to 128 symbols, `CONFIRM_N` 1 to 3, `IDLE_TIMEOUT` 8 and 64, `DEC_STAGES` 1, `tready` holds after each lock | lock frame delivered first and whole, first clean frame within 4 frame lengths at `CONFIRM_N` 2 or less | lock frame first and whole in every recovery of both builds, `CONFIRM_N` frames after the acquisition of the first unique word received clean after each event (wholly erased at `CONFIRM_N` 1, the next frame clean), 1.80 to 3.03 frame lengths at `CONFIRM_N` 1 and 2, among them 2.98 after the clipping burst of `u32_hold`, where a false candidate in sent frame 24 was rejected and the unique word of frame 25 taken as its backup, 3.71 to 4.03 at `CONFIRM_N` 3 | `top_recovery_lock` |
| Recovery at the reset frame-sync settings after a 2,000-symbol dropout ending 10 ADC samples before a frame start or 16 symbols into its unique word, with data windows that the correlator accepts planted in the frame of the dropout's end (one or two, unique words of 32, 64 and 128 symbols) or in the two confirm frames after it | first frame without erasure within 4 frame lengths of the first clean ADC sample | lock in sent frame 17 from the acquisition of the unique word of frame 15 in all 17 cases of both builds, every false candidate before that word rejected once (`UW_UNCONFIRMED` +0 to +3 over the recovery, equal to the generator's count in every run), first clean frame 2.969 to 3.009 frame lengths after the first clean ADC sample | `top_recovery_false_uw` |
| Recovery at the reset frame-sync settings after a 2,000-symbol dropout ending 10 ADC samples before a frame start, 512-symbol frames with one or two complete pilot blocks of 2 to 16 symbols (six layouts, two with a block cut at the frame end), 40 dB | lock frame delivered whole, first frame without erasure within 4 frame lengths of the first clean ADC sample | in every case of both builds the lock frame delivered whole from reset and after the dropout, first clean frame 3.007 to 3.009 frame lengths after the first clean ADC sample | `top_recovery_pilots` |
| Recovery at the reset frame-sync settings after a 2,000-symbol dropout ending 10 ADC samples before a frame start, with one to four planted windows that the correlator accepts ending 24 to 72 symbols before the end of the first clean unique word, so that the last of them is rejected only at its check shortly before the word's next frame; layouts without pilots, with 2- and 4-symbol blocks (fewer than 12 pilot pairs a frame) and with one or two blocks a frame, 40 dB | first frame without erasure within 4 frame lengths of the first clean ADC sample | lock frame clean in all 40 runs (13 and 4 cases in both builds, 6 in the large build), first clean frame 3.01 frame lengths after the first clean ADC sample, every planted window rejected once | `top_recovery_late_backup`, `top_recovery_late_backup_few`, `top_recovery_late_backup_far` |
| On-time items with no midpoint in every lane, in a row, at frame edges, with slips, across an input stop and at lock changes | every symbol as the model, none misplaced | as the model, 0 clean symbols misplaced | `seq_pair_orphan` |
| Neural EVM against the linear fallback, 32APSK through the Saleh transponder model, both banks on the same frames, output symbols bit-exact to the model on the input windows of a second run | at least 2 dB better | 2.84 dB (small), 2.79 dB (large), −17.3 against −14.5 dB | `top_eq_gain` |
| Same, model on 4,000 windows, two seeds | at least 2 dB better | 2.98 and 3.07 dB | `eq_gain` |
| QPSK to 32APSK with new mode table, rings, phases, labels and LLR scale in two FRAME commits under backpressure, the second pending until the old page drains (DR-9) | every frame bit-exact on its own page | 0 LLR differences, 1,684 slots on the old page and 3,656 to 3,832 on the new ones, 0 of 26,040 to 26,920 bits wrong | `top_capture_page` |
| Fallback under level and distortion steps and chatter with counts of one, 600 and 150 Mbaud | no overflow, banks as the model | no overflow, `MIXED_FB` 7 (small) and 8 (large) as the model predicts | `top_fallback` |
| Bank choice, hysteresis counts 1 to 255, mixed batches of every split, swaps, loads, no usable bank | as the model | as the model | `seq_fallback` |
| Memory-sourced runs, reference network, a four-layer 64 x 32 network, and one-layer 4 x 2 networks at `K1` 4, `STEP` 2, `BATCH` 1 | bit-exact | bit-exact, read-error windows erased | `top_capture_src`, `top_capture_src_k1_4` |
| Memory-sourced runs on rings shorter than two records, with SLVERR or DECERR write and read responses, and with write data ahead of its address | every run ends, nothing reaches the LLR port, records bit-exact | every run ends, every record on a short ring dropped and counted, no LLR beat, counts as the model, records bit-exact | `spad_src`, `top_capture_ring`, `top_capture_werr`, `top_capture_early`, `spad_cap_data_first`, `top_capture_rerun` |
| Memory-sourced run started in the clock after the sequencer reads idle, the last live beats held back by `tready` | the live frame keeps its last beats, the run only its own windows | every live frame whole, the run's 24 records its own and bit-exact | `top_capture_after_live` |
| Memory-sourced runs at `K1` 4, 8, 60 and 64, `STEP` 2 to 32, `BATCH` 0 to `COLS`, one to four layers with hidden widths 1 to 32 | bit-exact, no checker fires | bit-exact, no checker fired | `top_capture_src_sweep` |
| Networks in onnxruntime against the model | bit-exact | 0 differences over 6 networks | `onnx_export` |
| Filter SQNR against SciPy float64, roll-offs 0.05, 0.2, 0.35 at 2, 4, 8 samples per symbol | at least 45 dB | 56.7 to 60.8 dB | `mf_sqnr` |
| Filter at 4 and 1 samples per clock, 20 blocks | no gap, no overflow | no gap, no overflow | `mf_stream` |
| Reference network schedule (48 inputs, layers 32, 32, 16) | 224 cycles per two batches | 224 cycles, also with capture on | `seq_sched`, `spad_cap_sched` |
| Mixed batch of the reference pair | 112 + 48 cycles per batch | 320 cycles per two batches | `seq_mixed` |
| Narrow network schedule (8 x 1 x 4) | none stated | 42 cycles per two batches, as the two-slot schedule of the sequencer section gives | `seq_sched` |
| Timing lock, 2.13 to 8 samples per symbol, -100 and +100 ppm | within 4,096 symbols | 2,049 to 2,082 symbols | `str_track` |
| RMS timing error after lock | at most 0.02 symbol | 0.003 to 0.013 symbol | `str_track` |
| Timing lock margin at reset thresholds (`LOCK_ON` 23, `LOCK_AVG` 4), QPSK to 32APSK, roll-offs 0.05 to 0.35, 10 to 20 dB, frame runs | at least 2 | `LOCK_ON` 2.89 (small) and 2.17 (large) times the largest value on noise, acquisition 2.44 and 2.42, hold 6.38 and 5.96, lock within 2,082 symbols, both builds on one waveform | `str_lock` |
| Timing lock at roll-off 0.05 and 10 dB, 8PSK at 3, 16APSK at 2.13, 32APSK at 2.13 and 4 samples per symbol | lock held at reset thresholds | every case in both builds on one waveform, hold at least 5.80 (small) and 5.88 (large), acquisition at least 2.35 and 2.63 times `LOCK_ON` | `str_lock_low_rolloff` |
| Exactly 2 samples per symbol at 640 Mbaud, skips and inserts at window boundaries at 300 Mbaud (large) and 80 Mbaud (small), no carrier offset, front-end loop hold on | every drop marked, every slip repaired in order, no unerased wrong decision around a slip | drops marked, 36 skips and 36 inserts repaired, no unerased wrong decision around them; first run on window starts: 3 skips and 1 insert (small), 4 and 2 (large); second run aimed at window starts from the first run's landings: 36 skips and 22 inserts of 36 aimed (small), 7 and 7 of 14 aimed (large), and the test fails if a kind lands on no window start | `top_corner` |
| Slip mark placement and erasure, injected skips and inserts at 2.13 to 8 samples per symbol, QPSK and 32APSK | within the reset `SLIP_ERASE` of 2, no unerased wrong decision within 64 items of a slip | -2 to +1 items off, 0 unerased wrong decisions (the 16 wrong decisions of the 32APSK insert ramp are erased) | `str_events` |
| Slips at 2.13 samples per symbol through the whole chain, 8 skips and 8 inserts, 600 Mbaud (large) and 150 Mbaud (small), 35 dB | no unerased wrong decision within 64 symbols of a slip | 0, with 16 to 32 symbols erased per skip and 48 per insert | `top_corner` |
| Symbols erased by the timing erasure in clean tracking at 2.13, 4 and 8 samples per symbol | none stated | 0 in `str_events`, 0 of 8,040 (large) and 8,188 (small) data symbols at 2.13 and 0 of 23,793 and 24,020 at 4.27 and 4 in `top_corner`, up to 6.5% of items at 10 dB in the large build at 2.13 | `str_events`, `top_corner`, `str_lock_low_rolloff` |
| Clock offset +-100 ppm at roll-off 0.05, +-500 ppm at 0.2 and 0.35, 10 dB | lock held, no slip | every case in both builds, no slip, no loss of lock, lock within 2,082 symbols, lowest margins on 8PSK at +100 ppm 8.70 (small) and 6.67 (large) in hold, 3.05 and 2.32 in acquisition | `str_lock_offset` |
| Gardner detector on broken on-time and midpoint orders, tags and skips | as the timing specification | every error sum as specified | `str_gardner` |
| Carrier frequency after acquisition at 10 dB, 32-symbol unique word, pilots every 400 symbols | within 1/16 turn per pilot period | within 0.0141 (24 acquisitions and 4 relocks), 0.003 through the whole chain | `fsc_fine`, `top_freq` |
| Carrier events between pilot blocks (phase steps of 20 to 80 degrees, quarter-turn slips, frequency steps), 30 per case at 10 and 20 dB | no unerased wrong data | 0 unerased of 3,818 to 4,789 symbols wrong by the carrier, every closed segment entry as the model | `fsc_seg_check` |
| Data erased by the carrier check in clean tracking | none stated | 0 of 4,848 data symbols at 10 and 20 dB | `fsc_seg_check` |
| Timing skips and inserts on and next to the last symbol of the unique word, the header, a pilot block and a pilot block cut by the frame end, frame unit alone, full rate and random item counts | every block measured once, inserted items in no block, no data erased beyond the slip rule | every block of 14 frames per run closed once with the sums of its own symbols, no data symbol erased by the unit, every segment entry as its verdicts | `fsc_slip_block` |
| False candidates on data before the first clean unique word, frame unit alone: one, two and four copies of the unique word on a QPSK point and one ending 36 symbols before the word, `CONFIRM_N` 1 and 2, 30 dB; one or two copies after an erasure into a unique word of 32, 64 and 128 symbols at `CONFIRM_N` 1 to 3, 40 dB | lock at the rule's frame, the lock frame tentative from its start, one rejection per copy | lock declared `CONFIRM_N` frames after the first clean unique word in every case of both builds, each copy rejected once (all but the last of four copies by the pilot test before its check window), the lock frame taken from its start, and in `fsc_backup` clean at `CONFIRM_N` 2 and erased by the fine stage at `CONFIRM_N` 1 with the next frame clean; in one `fsc_false_cand` case at `CONFIRM_N` 1 the lock frame started 15 clocks after the last copy's check window and so was not tentative, as the interface states | `fsc_backup`, `fsc_false_cand`, `fsc_epoch_pos` |
| Inserts and skips after the last position of the unique word, the header and a pilot block in lock, frame unit alone, 2.18 to 2.72 samples per symbol, QPSK to 16APSK | each block closes once, data apart from the slip erasure | every block verdict in frame order, no data item tagged by the unit, every data item on its frame's mode | `fsc_insert_last` |
| Loss of lock (`RELOCK`, a fall of timing lock, an input stop) at positions 2 to 1,000 of frames with an erased header, an undecided header and at a frame start | every data symbol of a frame whose header is not decided erased, every started frame written | 0 of 37,406 data items in lock tagged beyond the input, 28 frames started in lock or tentatively, every one written | `fsc_erase_unlock` |
| Slips aimed after the last position of the unique word, the header and each pilot block through the whole chain, 2.72 samples per symbol, QPSK, 8PSK and 16APSK at 40 dB | no checker fires, erasures as the slip and segment rules, no unerased wrong decision | every target reached (small build: 7 to 12 skips and 8 to 12 inserts per target), 52 frames with 0 unerased wrong decisions and 0 erasures beyond the rules, 8 frames whose header lost its decision to the slip's timing erasure | `top_slip_block_end` |
| Timing lock detector with a label swap in the clock of a span update or up to two clocks before it, `LOCK_SPAN` 1 to 4 at 1.6 to 2 symbols per clock | averages as the model | every average and decision as the model in all 5 cases of both builds | `str_lock_exact` |
| Carrier steps mid-frame through the whole chain, 20 dB QPSK | no unerased wrong hard decision | 0, 9,272 of 13,332 symbols erased after the steps, 0 of 3,636 before | `top_car_step` |
| Carrier check off past the segment buffer (2,016-symbol pilot period, or `PILOT_LEN` 1) | check off, no hold | `SEG_OFF` set at every frame start, no entry waits | `fsc_seg_off` |
| Pilot-block phase error under frequency offset and phase noise | at most 4 degrees rms | 2.4 degrees rms | `fsc_carrier` |
| Pilot SNR estimate, 5 to 25 dB | within 1 dB | within 0.11 dB | `fsc_carrier` |
| AGC after a lasting 20 dB rise and fall | within 10% of target by `4 * RELEARN` + 40,960 and 40,960 samples | 37,888 and 30,720 samples, one relearn event | `fe_agc_step` |
| Dropout detection at reset settings | within 31 samples, covered by `GUARD_PRE` | 31 samples worst case, no tag on traffic at 128 codes rms | `fe_dropout` |
| AGC return after a full-scale burst, detection off | within 10% of target by 40,960 samples (reset AGC fields) and 5,120 samples (`AGC_SHIFT` + `DEC_STAGES` 0) | 36,864 and 4,096 samples | `fe_loop_sat` |
| AGC output power | target 1024, within 2% | 1024.5 | `fe_loops` |
| Front-end loop wander, 16APSK and 32APSK at 16 to 128 ADC samples per symbol, reset fields, 1 to 4 halfband stages | DC at most 0.04 of RMS, IQ 0.006, AGC 0.015 | DC 0.021 to 0.026, IQ 0.0010 to 0.0026, AGC 0.0016 to 0.0095 (unscaled at 128 samples per symbol DC 0.057, IQ 0.017) | `fe_rates` |
| Engine, post-processing and demapper against the model | bit-exact | bit-exact | `mxe_model`, `pp_model`, `dmap_model` |
| Window numbering wrap in one lock episode, window numbers of 12 bits (10 small), 20,480 windows (5,120 small), slips, a 600-clock stall | windows assigned without end, order and count kept | 5 wraps, every symbol exact, 20,463 of 20,480 (5,104 of 5,120) windows clean, the rest discarded at the final loss of lock | `seq_wrap` |
| Input stop longer than `IDLE_TIMEOUT` mid-frame, 600 Mbaud (large) and 150 Mbaud (small) 32APSK with 10% backpressure | open frame completed to its LLR count with every missing symbol erased, loss of lock, counter and interrupt, relock within 4 frames (the first frame without erasure starts within 4 frame lengths of the first sample after the resume) | as specified: frame completed to 900 symbols with every missing symbol erased and `tlast`, loss of lock, `INPUT_IDLE` counted and interrupting once per stop, none for the short stop or before the first sample, first clean frame 3 frames after the frame of the resume in both builds | `top_idle` |
| Frame lock after an input stop, frame unit alone | lost at once | 2 clocks after the idle flag | `fsc_idle` |
| Frame completed by the input-idle flush at `IDLE_TIMEOUT` 1 and 4 | first erased symbol where the flush rule of the chain latency section places it | exact in all 4 runs, 384 (small) and 256 (large) | `top_idle_flush_short` |
| Filter input-idle flag | as the matched filter section states | as the rule in every clock of 248,731, each case of the rule exercised | `mf_idle_flag` |
| Carrier offset step of 0.01 to 0.16 turn per symbol under frame lock | no unerased wrong data | every locked data symbol after the step erased or right | `fsc_freq_step` |
| Output stall longer than the window records, reference geometry, 12,000 clocks at the full rate | no symbol lost, order and count kept | 2,241 (large) and 565 (small) segments dropped and erased, no record queue overflow | `seq_stall_long` |
| Densest allowed pilot layout, tags and slips, 17,000-clock and 8,000-clock stalls | no symbol lost or misordered, frames dropped whole counted and released | 19 (small) and 119 (large) frames dropped whole, each reported untaken, every kept frame exact in count and order, 7 frames after the stall exact | `seq_dense` |
| Record queues of 64 entries, `STEP` 2, heavy tags | no overflow, every frame exact | 196 (small) and 592 (large) windows folded into void runs, every frame exact | `seq_fold` |
| FRAME and SEQ commit rules, 4,000 commits a quarter at each bound | as the rules table | every refusal code reached and as specified | `seq_rules` |
| Capture numbering over four wraps, 9-bit window numbers, `STEP` 2 | one record per window, in order | 2,048 records, numbering and overwrite check exact | `seq_cap_wrap` |
| Input capture of every `K1` from 4 to 64 across 4 KB boundaries at every line offset | every burst, byte and record as the model | as the model | `spad_cap_split` |
| Bank-load wait after a stall, reference pair | at most 9 S_E + N_L + 14 clocks (1,470) | 92 (large) and 401 (small) clocks, bound asserted in engine steps (`a_load_wait`) and in clocks outside output-stall and window-wait clocks (`a_load_wait_clocks`) in every simulation | `seq_banks` |
| AXI4-Lite read latency from `arvalid` to `rvalid` | as specified | 4 clocks on every idle read, 5 at reset release, every held read at its rule clock | `regs_latency` |
| Counter saturation and interrupt clear, counters built at 10 bits | as specified | every counter holds at its top and clears, every interrupt clears with events around the write | `regs_saturate`, `regs_irq_clear` |
| C register header against its generator and the interface tables | equal | equal, 231 offsets and 57 reset words checked against the tables | `regs_header` |
| Reset values, commit refusals, counters, interrupts, LLR beat format and meeting requests, from the interface specification alone | as specified | as specified in both builds, about 2,700 (small) and 1,900 (large) register checks, 0 of the LLR beats' hard decisions wrong | `top_user_regs`, `top_regs` |
| Random initial state, `top_e2e` on seeds 2, 3 and 11 | passes | seeds 2, 3 and 11 pass in both builds | `top_e2e_seeds` |
| RTL line and branch coverage per unit, whole suite, both builds | at least 90% per unit | lines and branches: `common` 100.0/100.0%, `dec` 100.0/100.0%, `dmap` 100.0/100.0%, `fe` 99.4/98.3%, `fsc` 99.9/99.3%, `mf` 98.4/97.3%, `mxe` 100.0/100.0%, `pp` 100.0/100.0%, `regs` 99.2/100.0%, `seq` 99.8/99.6%, `spad` 100.0/100.0%, `str` 100.0/100.0%, total 99.7/99.4% over 577 data files of 572 runs (the top holds only wiring) | `make coverage` |
| Test plan cover points | every point hit | every point of the plan hit (113 points and bins) | `make coverage` |
| SymbiYosys proofs of the engine schedule and drain (`mxe`), accumulator width (`mxe_pe`), loader ownership (`spad`), slip repair in both builds (`seq_in`, `seq_in4`), batch banks (`seq_bank`), bank choice (`seq_fb`) and load wait in batches (`seq_load`) | full | all eight full by k-induction, depths 6, 4, 4, 4, 4, 6, 3 and 4, about a minute with three at a time | `make formal` |
| One-line RTL faults, 30 drawn with shuf, 15 control and 15 data | each killed or proved equivalent, at most 2 waived | 28 killed, 0 survived, 0 proved equivalent, 2 waived (`dmap_3`, `seq_5`) | `make mutants` |
| Chain latency at 600 and 150 Mbaud (`DEC_STAGES` 0) and 150 and 37.5 Mbaud (`DEC_STAGES` 1) | as the chain latency table of the interface | frame start 226 to 227 (large) and 634 to 635 (small) clocks after the ADC, window assignment 266 to 267 and 682 to 683, step marks within 2 clocks | `top_latency` |
| Computed symbols of the frame completed by the input-idle flush | first erased symbol where the interface's rule places it | exact in all 8 runs, both builds, `DEC_STAGES` 0 and 1, where the check's count of ready windows and the interface's rule give the same symbol | `top_latency` |
| Small build, 150 Mbaud, 128, 256 and 512-clock `tready` holds every 4 frames on 10% backpressure | no overflow | no overflow, peak fill 256, 384 and 896 of 1,024 | `top_rate_hold` |
| Front-end loop hold through the chain, `DEC_STAGES` 0 to 4, `REF_GUARD` 8 | every sample within the guard of a unique-word, header or pilot symbol held, never early | large: held from 0.12 to 2.00 symbols before the guard to 0.00 to 1.88 after it; small: from the first sample inside the guard to 0.00 to 0.47 after it; 23 to 47 ranges per case | `top_hold` |
| Gate-level top-level test, one-layer 48 x 8 network at `STEP` 8, clean QPSK, 10% `tready` low, small build at 8 x 2, RTL | passes | 3 frames, 2,328 bits, 0 wrong, 0 erased | `make gls-test-rtl` |
| Same, `dec` netlist (26,904 cells, ASAP7 cell models) in the RTL top, Verilator | passes | 3 frames, 2,328 bits, 0 wrong, 0 erased | `make gls-test-unit-dec` |
| Every control output after reset from unknown state, RTL in Icarus | known | known on 256 clocks after reset | `make gls-reset-rtl` |

## Known issues

A line and a reason each. This is the one list of unbuilt features, unmet or unmeasured targets, known
failures and known weaknesses. A release has none of the data losses listed first, so this tree is not
a release.

Data loss still open:
- A timing excursion or slip slower than the timing unit's phase monitor reference is neither marked nor
  erased, so wrong decisions leave unflagged. After a symbol-clock step from -500 to +500 ppm at roll-off
  0.35, 32APSK at 30 dB and 2.13 samples per symbol leaves 104 (small) and 27 (large) wrong decisions
  unflagged, and a 400 ppm step at roll-off 0.05 makes QPSK slip by whole symbols with no mark
  (`str_slow_slip`). On one of five `str_events` draws at the reset `ERASE_THR` of 48 (draw 4, large
  build), one wrong decision beside each 32APSK step is unflagged. After timing lock at offsets of about
  400 ppm a timing error of up to 0.075 symbol is left unflagged for several frames (`top_restart_offset`).
- Without pilots (`PILOT_LEN` 0) the loop measures the carrier only at the unique word, and at 10 dB
  Es/N0 it keeps the error of the first fine step, about 5e-4 turn per symbol rms in the frame sync model,
  which turns the data by about a quarter turn rms over the 468 data symbols of a 512-symbol frame. The
  frame sync interface gives no frequency bound for that layout, and the carrier check of the data
  segments is off without pilots, so the wrong decisions leave unflagged. Over the frames of the 17 locks
  of `top_freq_late_backup_p0`, 17% (small) and 20% (large) of the unerased bits are wrong, up to 42% in
  one lock, where QPSK at 10 dB gives 0.08%, and that test fails on it.
- A `RELOCK` written in the one clock in which the frame unit judges the unique word of a frame in lock
  puts the unit in confirm on that word without loading the coarse estimate or running the fine frequency
  stage, so lock is declared two frames later on the frequency of the previous lock. Most frames of such
  a lock are erased whole, but in `top_relock_word` case `turn8` (small build), where that frequency is
  about 0.93 turn per pilot period off the new offset, two frames leave 132 unerased data symbols each
  with more than half of their bits wrong.

Failing tests, kept in the suite and marked `known_issue` in their `test.cfg`, each with the messages of
its failure in `known_failure` lines:
- `str_slow_slip` (both builds): the slow slips and excursions above.
- `fsc_seg_turn` (both builds): the whole-turn frequency step of the known weaknesses.
- `top_restart_offset` (both builds): after each timing lock at a symbol-clock offset of about 420 ppm the
  loop's integrator still lacks part of the offset, and the timing error of 0.04 to 0.075 symbol that
  remains lasts about 7 frames, is not flagged and decides 32APSK symbols wrong at 40 dB (4 with a nonzero
  LLR in the small build at 2.13 samples per symbol, 2 in the large build at 3.05). This is a data loss of
  the same kind as `str_slow_slip`. The top-level benches program `KI_SHIFT` 21 at every rate where the
  timing design's table gives 20 below 2.5 samples per symbol, which doubles the error in the small-build
  case, and their error-rate allowances (1e-3 per run, 1e-2 per frame) let such errors through.
- `fsc_fine_lock_one_small` (small build): with one complete 8-symbol pilot block a frame at 10 dB
  Es/N0, the first pilot block of the lock frame is 17.4 degrees off in run 9 of 12, above `SEG_THRESH`,
  so part of that lock frame is erased and the first frame without erasure comes a frame later. The word
  end of the fine stage's unique-word pair is the sum of the word's +1 symbols, which a leftover DC offset
  biases as it biases a pilot block, and with half the word's symbols it carries about twice the noise of
  the pattern-weighted sum (the large build's runs, `fsc_fine_lock_one`, pass).
- `top_freq_pilots_one8b` (both builds): with one complete pilot block of 8 symbols a frame at 10 dB
  Es/N0, acquisition 15 of the run (offset -0.00362 turn per symbol) settles +0.967 turn per pilot period
  off, as the unique-word pair of the second fine step can when the first-step error passes half a turn
  over its lag (about one acquisition in 180 by the frame sync interface). Its pilot blocks then pass
  `SLIP_THRESH` as cycle slips (12 in the small build, 11 in the large), which leave the loop frequency
  alone, so `FREQ` is still 0.945 turn per pilot period off at the end of the file while frame lock
  holds. The carrier check of the data segments erases all 11 frames of that lock whole, so no wrong
  decision leaves unflagged, but the data stay lost until a `RELOCK`. The other 15 acquisitions, and the
  96 acquisitions of each build in `top_freq_pilots`, stay within 1/16 turn per pilot period and the bit
  error bound of the check.
- `top_freq_late_backup_p0` (both builds): the data loss without pilots above, after each late switch
  to a backup at 10 dB Es/N0. The lock frame of every acquisition has its header decided, but the frames
  of 16 of 17 locks (small) and all 17 (large) are beyond the check's bit error bound of 1e-2.
- `top_relock_word` (both builds): a `RELOCK` in the clock in which the frame unit judges the unique word
  of a frame in lock, 10 or 11 clocks after the word's last item leaves timing recovery, starts an
  acquisition without the coarse estimate and the fine stage (the data loss above) in 3 of the 31
  acquisitions of every case in the small build, and in 1, 4 and 3 in the large build. Lock is then
  declared on the previous lock's frequency, 0.12 to 1.84 turn per pilot period off the new offset, and
  in case `turn8` the small build delivers unflagged wrong decisions.
- `top_stall_long` (both builds): after a 19,661-clock `tready` hold the frames held through the stall
  leave erased at the output rate, so input after the stall is dropped until they drain. In the small
  build the first clean frame comes 5 frames after the stall where the test asks 4 (the interface states
  no bound, and the 4 frames are the requirements' recovery figure for a dropout). In the large build the
  frame completed after the input stop has 516 erased symbols before its erased end, which the bench's
  check of the stop does not allow even in a run with overflow; whether they are dropped segments is not
  traced.

Sign-off steps not done yet:
- `make pnr` fails. With a hold budget on every port (every input may change 32 ps after the clock and
  every output must hold until then) and the clock integration rule of `doc/synthesis.rst`, thirteen runs
  have finished with every slack met at both corners, no DRC and every net routed (`make pnr-<run>`,
  figures by `make pnr-report`, worst setup and hold slack over both corners): the engine at 4 x 2
  (24,334 cells, setup 126 ps, hold 19 ps, clock at its reference flip-flop 184 ps after the port at the
  slow corner), the filter's W32 twiddle on two paths (9,873 cells, 753 ps, 16 ps), its W256 twiddle
  (13,638 cells, 298 ps, 15 ps), `dec` (27,749 cells, 662 ps, 23 ps, clock at its reference flip-flop
  214 ps), `regs` (37,994 cells, 82 ps, 18 ps, clock at its reference flip-flop 231 ps), `str` (37,674
  cells, 1,040 ps, 9 ps, clock at its reference flip-flop 215 ps), `dmap_nvar` (6,242 cells, 341 ps,
  16 ps), `dmap_pack` (7,058 cells, 667 ps, 22 ps), `fe_guard` (10,255 cells, 479 ps, 21 ps), `fsc_tree`
  (11,313 cells, 687 ps, 26 ps), `fsc_vec` (11,530 cells, 734 ps, 15 ps), and on the current RTL of the
  frame unit `fsc_pos` (6,898 cells, 278 ps, 16 ps) and `fsc_acc` (8,045 cells, 764 ps, 22 ps).
  `fsc_fine` passed on the RTL before the +1-symbol word sum of the fine stage's unique-word pair and
  fails setup by 113 ps on the current RTL (13,729 cells, path not traced). `fsc_pos` and `fsc_fine` take
  port budgets of their own from
  their neighbours inside the unit (`syn/boundary.sdc`, `doc/synthesis.rst`), and `fsc_pos` was timed
  again against them by `make pnr-retime-fsc_pos` after its layout. Four more runs fail setup on paths
  that are combinational from an input to an output of the submodule, which the boundary split charges at
  both ends: `fe_loop` (20,679 cells) by 0.13 ps on the feed-through from `fe_drop_pwr` to `fe_stat`,
  `spad_cap` (14,741 cells) by 607 ps, `seq_sched` (18,727 cells) by 287 ps and `seq_store` (18,760
  cells) by 293 ps, and `spad_cap` also fails hold by 0.96 ps at the fast corner on the write of its data
  buffer macro. The layout report fails when a port other than `clk` lacks a minimum or maximum delay,
  when a corner has no timed path, or when a figure is not a finite number. `pp` at 8 x 2, `spad_store`
  and `seq_front` are synthesized under 40,000 cells by `make pnr-synth` but not laid out. No run covers
  the demapper lane (about 72,000 cells in one module), the correlator history and carrier loop logic of
  `fsc` with its backup measurement, the logic of the `fe` top (about 13,000 cells) and the smaller
  modules listed in `doc/synthesis.rst`, because these need an RTL split before they fit. The large build
  is not laid out.
- `make gls` has not passed on the current RTL. The registers of `s_axil_bresp`, `s_axil_rresp`,
  `m_axi_wlast` and `m_axis_llr_tlast` are reset and `make gls-reset-rtl` passes, but the gate-level
  netlist has been rebuilt for nine units only (not `pp`, `fsc` or the top), so `make gls` has not been run
  on it. The gate-level top-level test passes on the RTL at 8 x 2 (`make gls-test-rtl`) and with the `dec`
  netlist in the RTL top (`make gls-test-unit-dec`), and the other unit netlists have not been run that
  way. The whole netlist does not fit the machine (an estimated 20 GB for Verilator), and the flat
  synthesis of the whole top has not been run.
- `make synth` rows of `spad` and `regs` (both builds) and every large-build row other than `fe`, `str`,
  `seq` and `fsc` predate this tree's latest RTL changes, and the `spad` rows also predate the tentative
  lock frame, the pairing of every on-time item and the capture run end. The small build's `fe`, `dec`, `mf`
  and `dmap` rows were synthesized again on an earlier tree of this release, before the front-end hold and
  timing changes. The large build's `pp` and `mf` have no figure on their current RTL.
- Most units are over the 40,000-cell unit limit, in the small build `fsc` 174,379, `mf` 99,458, `dmap`
  89,226, `pp` 76,809, `seq` 68,452, `spad` 54,963, `mxe` 48,096 at 8 x 2 and `fe` 43,812, and more in the
  large build (`doc/synthesis.rst`). The engine at the small build's full 32 x 4 array is 343,579 cells.
- The filter's W32 twiddle sums about 20 rows of two constant products in one carry-save stage with no
  carry chain, past the letter of the one-multiply-per-stage budget. It meets the clock with 1,288 ps, and
  the filter design states it as an exception.
- Not proved: a frame dropped whole for lack of record-queue room (the slip-repair harness holds room
  high), the window store, windows and batches, the tag queue, and the use of the window hold and of the
  sequencer clear after an abandoned tentative episode by the units behind `pkd_seq_in`. The slip-repair
  proofs take the lock and tentative flags free under the frame unit's rules (`doc/verification.rst`). The bank-load wait bound of 9 S_E + N_L + 14 clocks, derived for alternating batches, is asserted in engine steps and in clocks outside output-stall and window-wait clocks in every
  simulation, not proved in clocks, and there is no bound while the output buffer is held full. The
  `seq_load` proof's inductive lemma reads the batch queue and slot state by hierarchical path.
- Two mutants are waived, `dmap_3` and `seq_5`, each because the reset value it changes is overwritten before
  any port can see it, with no eqy proof.
- Coverage holes in units above 90% are listed in `build/coverage/holes.txt` and not all examined, among them
  the case arms of `pkd_seq_geo`.

Known weaknesses:
- Each unit's port budgets are taken from the clock at one reference flip-flop, so they hold at the top
  level only if the top-level clock tree brings the reference flip-flop of every unit to the same arrival.
  The top level is not laid out,
  so the rule is not checked. `make synth` times setup only, and port hold is checked only in the layouts.
- A false correlator candidate on data before the first clean unique word is rejected at its own pilot
  blocks, or a frame later at its unique word, and the true word held as a backup takes over, also when
  the switch comes after the word's next frame has begun (`top_recovery_late_backup`). It still costs a
  frame when two false candidates before the word are both rejected late, when a timing slip falls in
  the measured unique word and header of the word's next frame, when the layout's last complete pilot
  block ends less than about 46 symbols after the header (RB-4), or when more than four false candidates
  come before the word (frame sync interface, Frame lock and the first frame). Two late candidates come
  in about one recovery in 2,500 in a layout with fewer than 12 pilot pairs per frame (none with
  `PILOT_LEN` below 2), and on random QPSK data with pilot blocks of 8 or 16 symbols about one candidate
  in 4 x 10^5 passes the pilot test, estimates not measured by `make test`. At the reset `ACCEPT_FRAC`
  about one frame of search in ten holds a false candidate with a 32-symbol unique word and fewer than
  one in 500 with 48 symbols or more.
- Apart from such candidates, recovery within 4 frames holds at `CONFIRM_N` 2 or less. At 3 the first
  clean frame came 4.03 frame lengths after the first clean sample (`top_recovery_lock`), as the frame
  sync bound of `CONFIRM_N` + 1 frames allows.
- The frame in which lock is declared is not delivered when its descriptor entry is still held at its
  start (16 frames in flight at re-acquisition), or when a FRAME commit lowers `CONFIRM_N` after that frame
  has started, and the next frame is then the first. Neither case is tested.
- `RESTART` ends frame lock, so after a restart in lock the chain reacquires from search. Timing lock needs
  about 2,000 symbols and frame sync then acquires again (first clean frame in the `top_restart` row).
  Windows not yet issued at the fall of lock leave erased, so under a held LLR port whole frames received
  well before the restart can leave erased (frames 8 to 10 under a hold in a probe run).
- Frames that start in lock while the sequencer still drains the previous episode behind a held LLR port
  are not taken, as the sequencer section states, and no counter counts them. In one large-build probe
  run 6 frames went so and the first clean frame came 6 frames late.
- A 128-symbol unique word with `UW_PAT2` and `UW_PAT3` left at their reset value of 0 was seen in one
  probe run to declare frame lock and then deliver every frame wholly erased with mode 14. It is not
  reduced further.
- A memory-sourced run started beside a SEQ commit is safe by reasoning (the commit's clear lands no later
  than the run's own entry clear), not by a test. By reading, the run's first word could be accepted in
  the clock before that entry clear and be wiped; no test offers a word that early, and it is not checked.
- After a label swap of the timing lock detector the relabelled strobes reach the detector about 20
  clocks later, so at `LOCK_SPAN` 4 and about 2 symbols per clock the next two or three spans still add
  sums under the old labels into the swapped averages, which can push them toward a second swap. This is
  found by reasoning, not simulated, and the timing design does not address it.
- A loss of lock closes the waiting segment entries in its own clock, so a carrier bound of an item
  tagged in lock that is judged a few clocks later fails, and the data segment before it is erased (up
  to 224 data symbols in `fsc_erase_unlock`). No symbol is left unerased by it.
- The large build's pairing stage holds one on-time item per clock and relies on the timing unit's item
  order (one on-time item follows another only across an empty clock). `a_pair_every_on` asserts it in
  every simulation, and the slip-repair proofs assume it.
- The window capacity of the sequencer section (Window rate and overflow) leaves out the slot waits of
  layers with fewer steps than their turn-around, so it overstates the rate of narrow networks (0.22
  windows per clock against 0.19 measured in the small build's narrow `seq_sched` scenario). In the large
  build the same network at batches of 16 ran at 48 clocks per two batches instead of 42, because the next
  batch was not formed when a slot came free, and the cause is not found.
- When the input resumes before the filter has passed the idle flag on (a stop just past a short
  `IDLE_TIMEOUT`), the flushed frame can leave erased from an earlier batch boundary than the flush rule
  gives, as the chain latency section states. Only the unit test `mf_idle_flag` exercises that case. The
  filter holds the flag 128 clocks past its last output so that the sequencer can assign the last windows,
  a figure sized by reasoning and measured only at 150 and 512 Mbaud (8 to 30 clocks needed).
- At loss of lock the sequencer discards from the first window not yet started in the engine, while the
  sequencer section says a batch is issued at its close, so a batch that has closed but waits for the
  engine may leave erased against the text. This is not tested.
- A `SRC_START` written after `SRC_BUSY` has fallen but while the run's closing clear is still under way
  is refused, found by reading the sequencer and not tested.
- Live capture records are checked at the top level only by the sign of their LLRs against the port, and
  bit-exactly only in memory-sourced runs. Write data ran at most one record ahead of its address in
  every top-level run, so the burst checker's pairing is tested at the ports to that depth.
- `spad_src` drives the scratchpad with a stand-in for the sequencer and output buffer. A memory-sourced
  run ends only once `SRC_COUNT` windows have left the output buffer, so if fewer came out the run would
  hang, not fail an assertion (`eq_run_end` checks the count when the run ends).
- The small build's `tready` tolerance is measured, not a bound: 512-clock holds every 4 frames on 10%
  random backpressure gave no overflow at 150 Mbaud (`top_rate_hold`). `top_fallback`, whose mixed batches
  slow the engine, still uses 128-clock runs in the small build.
- A frequency step of a whole turn per pilot period leaves every pilot block in phase, so the carrier check
  of the data segments and the unique-word tests miss it and the data between blocks rotate unflagged
  (`fsc_seg_turn`). With the reset `FINE_UW` of 0 about 3 acquisitions in 1,000 at 10 dB with a 32-symbol
  unique word are expected to settle so (an estimate, not measured). With one complete pilot block a frame
  about one acquisition in 180 at 10 dB settles a whole turn over the unique-word pair lag off (estimate,
  seen once in 32 such acquisitions of `top_freq_pilots_one8b` and `top_freq_pilots`). Neither state is
  ever corrected: the unique word then counts as a cycle slip, which leaves the frequency alone, and lock
  holds, so with one block a frame every frame is erased until a `RELOCK` (design review RB-1).
- When the pilot period is shorter than the carrier loop's latency of about 24 clocks times the symbol
  rate (up to about 46 symbols at 2 symbols a clock), several pilot blocks are measured against one
  prediction and each applies its correction, so by a model of the loop outside `make test` a 0.3-turn
  phase step makes a lasting limit cycle of slips, and at `PILOT_LEN` 2 and `PILOT_SPACING` 8 the reset
  `CAR_KP` is above the loop's stability limit. No test covers such short periods (RB-2).
- The header vote of the first fine step is taken against the unique-word sum, so that step resolves a
  frequency error only within about 1/(4 `L_h`) turn per symbol, less than the half-word range the frame
  sync interface gives, which matters with `FREQ_EN` 0 and large offsets (RB-7, found by review, not
  tested). A pilot rejection with a short pilot period can hand over late at blocks other than the last of
  the frame (RB-8), and the outcome of a `FINE_EN`, `FINE_UW` or `FINE_PILOT` commit while the fine stage
  runs is not stated (RB-10).
- The carrier check of the data segments is off, with status `SEG_OFF` set, when `PILOT_LEN` is below 2 or
  the pilot period (`PILOT_SPACING` + `PILOT_LEN`) exceeds the demapper's segment buffer, 768 symbols in the
  small build and 1,792 in the large. Such layouts carry the carrier change weakness of a check that sees
  only the unique words.
- A skip or an insert in the later part of a unique word shifts the symbols before it against the
  pattern in the correlator window that decides the word, so with the reset `ACCEPT_FRAC` the word is
  missed (in `fsc_slip_block` a skip over position `UW_LEN - 2` and an insert after it). The missed word
  fails its segment bound, which erases the last data segment of the frame before and segment 0 of its
  own frame on top of the sequencer's slip erasure, and its frame gets no unique-word loop update. The
  correlator takes inserted symbols and has no placeholder for a skipped one.
- A data symbol that still waits for its segment's verdict at the head of a full segment buffer leaves
  erased. This release has no counter or cover point of its own for it.
- At low Es/N0 the reset `ERASE_THR` of 48 tags up to 6.5% of items in the large build at 2.13 samples per
  symbol (`str_lock_low_rolloff`, 32APSK at roll-off 0.05 and 10 dB), and at the reset erasure reach each
  tag erases whole windows. Raise `ERASE_THR` or set it to 0 on such links. `ERASE_THR` stays 48 because
  over five `str_events` draws the lowest value that leaves a wrong decision unflagged is 64.
- A study run outside `make test` on the timing unit alone, one run each, saw 32APSK at roll-off 0.05 and
  30 dB in clean tracking leave wrong decisions with no slip: 380 (large) and 28 (small) at 2.13 samples
  per symbol, and 8 (large) at 4. This is not analysed and no test in `make test` measures it.
- The AGC gain cannot fall below 1/64 (`AGC_GAIN_MIN`), so an `AGC_TARGET` below about 8 is not met on a
  near-full-scale input. At an `AGC_SHIFT` + `DEC_STAGES` above log2(4 x `LANES` x `AGC_TARGET`) the rising
  step from the minimum rounds to 0, which is not tested. The recovery bounds of `fe_loop_sat` are measured
  at `DEC_STAGES` 0 only.
- A frame whose header bits are all erased carries the previous frame's mode with every data symbol
  erased, and a short burst over only the header erases the whole frame.
- Input capture reads one window-store word per free clock, so at 600 Mbaud it drops most records
  (dropped whole and counted, as specified). In the large build at 320 Mbaud it also falls behind with the
  bench memory's 60-clock write latency and drops records, as the capture-buffer rule allows.
- A bank swap applies from the first window assigned 4 clocks after the write, and windows are assigned
  after their samples have passed the whole chain (266 clocks after the ADC at 600 Mbaud, 682 at 150 Mbaud,
  more while the engine is behind). A swap therefore also applies to windows whose samples reached the ADC
  before the write, and during an input pause to every window still held in the front end and filter.
- Dropouts shorter than 31 samples can be missed, because the detector works on fixed 16-sample blocks. A
  dropout at a DC offset is detected only after the DC loop and the dropout reference settle on it (about
  100,000 x 2^`DEC_STAGES` samples after reset), unless the offset is loaded with `DC_LOAD`. At 64 or more
  ADC samples per symbol, 16-sample blocks of 32APSK at 128 codes can fall below the reset `DROP_LEVEL`.
- The frame unit holds the front end's DC and IQ loops over the unique word, header and pilots only while
  both it and timing recovery are locked. Until then the loops run blind and carry the bias of these
  real-valued symbols at zero carrier offset. The AGC step bounds are measured at `DEC_STAGES` 0 only.
- After each lock the frame unit measures the symbol rate over five times 4,096 front-end samples before
  it holds the front-end DC and IQ loops, about 10,000 symbols near 2 samples per symbol. `REF_LEAD` has
  no effect and is still stored by the register block. A FRAME commit during a hold is tested in the unit
  test `fsc_hold_burst` only, and a `DEC_STAGES` change in lock is not tested.
- The equalizer gain has been measured at the top level only at input back-off 2 dB, 30 dB Es/N0 and 4
  samples per symbol, and the banks are trained at that back-off only. In the model the gain is 1.67 dB at
  1 dB back-off. The training windows come from a behavioural receiver model.
- After an output stall that overflows the window store, segments are dropped until the windows held at
  the stall have left, 4,233 to 6,308 clocks after a 5,000-clock stall (`top_latency`). No recovery bound
  is specified.
- `top_capture_page` allows 48 clocks beyond the front-end, filter and timing latencies for a frame
  start, where the interface states 1 to 2 clocks.
- A filter coefficient write in the clock of a FRONT page swap lands in the page that becomes active and
  leaves `PEND` set, so the next FRONT commit swaps back. The filter section of the interface documents it,
  and no test covers it.
- `mf_gaps` runs in the large build only, because the small build's transform slot needs more clock lines
  than the bench holds.
- `top_e2e` and `top_smoke` keep benches of their own, so they add two compiled top-level models per build
  beside the script player's. The Python stimulus generators take about 500 s of CPU time in `make test`.
- Five files are over the 600-line guideline: `pkd_top.v` (1,122 lines, wiring only), `pkd_fsc.v` (793),
  `pkd_fsc_car.v` (686), `pkd_dmap.v` (658) and `pkd_seq.v` (636, mostly ports and wiring). The last four
  grew past it with the carrier check of the data segments and the frame admission, and are not split yet.
- The testbench's AXI4-Lite tasks take one clock more for a read that directly follows a read, and for a
  write that follows a write, because Verilator 5.052 applies the previous call's final `rready` or `bready`
  clear after the next call's set in the same time step. The block answers every idle read 4 clocks after
  `arvalid` and every write 3 clocks after `awvalid` (measured on `top_capture_src`).
- The flushed-frame check of the top-level script tests allows a held filter block and four unassigned
  windows at the end of the file, a wider range than the interface's flush rule. `top_latency`'s exact
  check counts a window as ready once segment `w + b` is complete, 4 symbols early at the reset geometry,
  and gives the same symbol as the rule in all its runs, so the suite does not test the later ready point.
