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
| Front end | `pkd_fe` | FEATURES_FE |
| Decimation | `pkd_dec` | FEATURES_DEC |
| Matched filter | `pkd_mf` | FEATURES_MF |
| Timing recovery | `pkd_str` | FEATURES_STR |
| Frame sync and carrier | `pkd_fsc` | FEATURES_FSC |
| Inference sequencer | `pkd_seq` | FEATURES_SEQ |
| Matrix engine | `pkd_mxe` | FEATURES_MXE |
| Post-processing | `pkd_pp` | FEATURES_PP |
| Scratchpad and loader | `pkd_spad` | FEATURES_SPAD |
| Soft demapper | `pkd_dmap` | FEATURES_DMAP |
| Registers and statistics | `pkd_regs` | FEATURES_REGS |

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
