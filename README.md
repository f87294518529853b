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
| `doc/` | `interface.rst` (ports, streams, registers), `design.rst` (microarchitecture), `design_review.rst` |
| `sw/` | C register header `pkd_regs.h` and its generator |
| `syn/` | Elaboration script |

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

## Measured results

RESULTS

## Known issues

KNOWN
