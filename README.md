# Puku-DEMOD

Puku-DEMOD is a wideband satellite forward-link demodulator with an INT8 neural equalizer, delivered as
Verilog-2005 RTL for one 320 MHz clock on ASAP7. It takes a 4-lane (large build) or 1-lane (small build)
12-bit complex ADC bus and delivers soft decisions on an AXI4-Stream LLR port, configured over AXI4-Lite and
loading its weights through a 128-bit AXI4 manager.

```
ADC -> fe -> dec -> mf -> str -> fsc -> seq ==> mxe -> pp -> dmap -> LLR stream
                                         ^        ^      |
                                         +- spad -+------+   (weights, windows, hidden layers, output)
                                            |
                                  AXI4 manager (loader, capture)      regs <- AXI4-Lite
```

| Unit | Module | State in this release |
|---|---|---|
| Front end | `pkd_fe` | DC removal, IQ gain and phase correction and AGC by loops that can be frozen, read and overwritten; clip, impulse and dropout detection with guarded blanking and erasure tags; loops hold on tagged samples |
| Decimation | `pkd_dec` | Four fixed shift-and-add halfband stages, 0 to 4 enabled at run time, first stage polyphase at `LANES` samples per clock, tags widened over each stage's span |
| Matched filter | `pkd_mf` | Overlap-save RRC filter through the 8 x 32 mixed-radix transform with 2 x `LANES` paths, three-multiply complex multipliers, shift-and-add constant twiddles, two-page coefficient store, tag delay and widening |
| Timing recovery | `pkd_str` | NCO with at most one strobe per input sample, cubic Farrow interpolator per lane, Gardner detector and PI loop, lock detector, skip and insert marking on complete on-time and midpoint pairs |
| Frame sync and carrier | `pkd_fsc` | Differential unique-word correlator with N-frame confirmation, flywheel and loss of lock, coarse frequency by CORDIC, header majority vote, per-frame descriptors, pilot-aided phase and frequency loop with a rotator per lane, cycle-slip detection, pilot SNR |
| Inference sequencer | `pkd_seq` | Slip repair, INT8 quantization, frame-aligned windows from registers, four-bank window store with tile reads, batches in two slots with alternating layer jobs, erasure reach, overflow at segment granularity, loss-of-lock completion, tag FIFO. Fallback, mixed batches, capture and memory-sourced windows are not built |
| Matrix engine | `pkd_mxe` | `ROWS` x `COLS` output-stationary array of three-multiply INT8 complex MACs with 32-bit accumulators and shadows, register-pipelined broadcast, shift-chain drain |
| Post-processing | `pkd_pp` | Per-row bias and scale, round-half-to-even requantization with saturation, split-complex ReLU or 64-entry table, hidden buffers and the two-batch output buffer |
| Scratchpad and loader | `pkd_spad` | Two weight banks with bank parameters, loader with INCR bursts that never cross 4 KB and four reads outstanding, read-error abort, image checks, exclusive bank ownership and refusal of a load to the primary bank |
| Soft demapper | `pkd_dmap` | Max-log LLRs for QPSK, 8PSK, 16APSK and 32APSK from register radii, phases and labels in two pages chosen by the frame descriptor, per-bank noise variance from pilots with a table reciprocal, erasures, packing into AXI4-Stream beats |
| Registers and statistics | `pkd_regs` | AXI4-Lite with one write and one read per clock, shadowed configuration in three commit groups with rule checks and refusal, saturating counters, sticky interrupts with enables, generated C header |

## Repository

| Folder | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, shared localparams in `rtl/include/`, file lists `pkd_large.f` and `pkd_small.f` |
| `dv/` | Reference model (`dv/model/pkd_model`), testbenches (`dv/tb/<test>/`), bound checkers (`dv/checkers/`), test runner |
| `doc/` | `interface.rst` (ports, streams, registers), `design.rst` (microarchitecture), `design_review.rst`, `verification.rst` (formal proofs), `synthesis.rst` |
| `sw/` | C register header `pkd_regs.h` and its generator |
| `syn/` | Elaboration script, synthesis configurations and constraints |
| `mk/` | Make fragments for the flows outside CI (`make formal`, `make synth`) |

## Running the checks

The test command is

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make elab` has Yosys elaborate both builds and
refuse any latch, combinational loop, undriven or multiply driven net, and `make test` builds and runs every
self-checking test in `dv/tb/` in both builds on fixed seeds. `python3 dv/run_tests.py NAME` runs one test.
The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with NumPy and SciPy
(`dv/requirements.txt`). `bash .ci/run` installs the Python packages and runs the test command.

The top-level test `top_e2e` runs the whole chain in both builds: it loads a one-layer network fitted by
least squares through the AXI4 manager (with an injected read error and a refused load first), receives QPSK
frames on a clean channel and, after a reset under traffic, on a 13 dB channel with frequency and timing
offsets, and checks lock, the LLR count per frame, payload bits in order, erasure flags and the status
counters while the FEC model holds `tready` low on 10% of clocks in runs of up to 512 clocks.

`make formal` runs the SymbiYosys proofs listed in `doc/verification.rst` (about 3 minutes, outside CI),
and `make synth` runs the OpenROAD flow's synthesis on each unit (`doc/synthesis.rst`, outside CI).

## Measured results

Every figure below was measured by `make test` in the named test, on both builds unless the test says small.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Filter SQNR against SciPy float64, roll-offs 0.05, 0.2, 0.35 at 2, 4, 8 samples per symbol | at least 45 dB | 56.7 to 60.8 dB | `mf_sqnr` |
| Filter at 4 and 1 samples per clock, 20 blocks | no gap, no overflow | no gap, no overflow, output-buffer peak 68 and 65 samples | `mf_stream` |
| Timing lock, 2.13 to 8 samples per symbol, -100 and +100 ppm | within 4,096 symbols | 256 to 769 symbols | `str_track` |
| RMS timing error after lock | at most 0.02 symbol | 0.003 to 0.014 symbol | `str_track` |
| On-time EVM after lock | at most -25 dB | -28.6 to -31.0 dB | `str_track` |
| Drops at exactly 2 samples per symbol | every drop marked | every drop marked, items plus skips equal symbols sent | `str_track` |
| Pilot-block phase error under frequency offset and phase noise | at most 4 degrees rms | 2.4 degrees rms | `fsc_carrier` |
| Pilot SNR estimate, 5 to 25 dB | within 1 dB | within 0.11 dB | `fsc_carrier` |
| Reference network schedule (48 inputs, layers 32, 32, 16) | 224 cycles per two batches | 224 cycles | `seq_sched` |
| Engine, post-processing and demapper against the model | bit-exact | bit-exact | `mxe_model`, `pp_model`, `dmap_model` |
| AGC output power | target 1024, within 2% | 1024.5 | `fe_loops` |
| DC and IQ gain estimates after convergence | within 1% | within 0.05% | `fe_loops` |
| IQ phase estimate after convergence | within 0.01 | within 0.0005 | `fe_loops` |

The sustained-rate target (600 Mbaud large, 150 Mbaud small, 40,000 symbols under 10% backpressure), the
recovery target after a dropout or clipping burst, and the equalizer-gain target have no test yet and are
not measured.

## Known issues

A line and a reason each. This is the one list of unbuilt features, unmet or unmeasured targets, known
failures and known weaknesses.

Features not built yet:
- Fallback to the linear bank (per-window decision from input power and decision distance with hysteresis,
  per-bank distance ranges), mixed batches and the fill-mark rule (review findings DR-2 and DR-3). Windows use
  the primary bank, and the bank field and tags that fallback needs are in place.
- Capture of windows to the memory ring and memory-sourced windows. The ring format is specified, the
  registers are stored with no effect, and the manager's write channels stay idle.
- Export of the networks to QLinear operators and runs in onnxruntime.

Targets not measured yet, because no test exists:
- Sustained rate, 600 Mbaud 32APSK large and 150 Mbaud small over 40,000 symbols with 10% FEC backpressure
  and no overflow (DR-0 at the top level, DR-11 at 600 Mbaud).
- Recovery to frame lock and valid LLRs within 4 frames after a 2,000-symbol dropout or a clipping burst.
- Equalizer gain of at least 2 dB over the linear fallback on 32APSK through a Saleh-type amplifier model.

Sign-off steps not done yet:
- Coverage and mutation runs are not set up, and `make formal` runs outside CI.
- `make synth` (outside CI, results in `doc/synthesis.rst`) puts 4 of 11 units under the 40,000-cell unit
  limit in the small build: `dec` 26,904, `regs` 26,490, `spad` 38,355 and `str` 34,884 cells. Over it are
  `fe` 40,203, `mf` 145,895, `dmap` 97,426, `pp` 76,560, `fsc` 121,593, `seq` 131,862 (57,874 large, where its window store
  maps to macros) and the engine at the reduced 8 x 2 array, 49,750 (about 3,100 cells a PE against the
  budget's 1,000). `str` is 109,810 in the large build. The large build of the other
  units has not been run.
- Layout (`make pnr`), timing at the slow and fast corners and the gate-level run from X are not done, so no
  unit has timing evidence at 320 MHz yet.

Known weaknesses:
- With no valid bank, the sequencer runs each window as a one-layer job on a bank that no load owns and
  erases every output, while the scratchpad checker forbids any read of an invalid bank. No test reaches the
  case, and the specification has to choose between allowing such reads and routing erased windows around
  the engine.
- The sequencer proof is bounded (30 clocks from reset, the repair stage at `LANES` 1 only), the bound on the
  wait for a bank load (DR-8) is not proved, and the engine proof runs at `COLS` 2.
- The filter's three-multiply products are 17 x 17 bits and the interpolator's Horner stages up to 21 x 16,
  over the 16 x 16 stage budget.
- The timing lock detector's margin is about 10% at roll-off 0.25 with long runs of equal pilot and header
  symbols, so the end-to-end test lowers `LOCK_ON` to 16.
- The end-to-end test checks hard decisions, counts, order and flags, not LLR values, because the chain
  model's loops are behavioural.
- A frame whose lock is lost before its header is decoded carries the previous frame's mode in its
  descriptor, and a FRAME commit during the search restarts the search.
