# Inuvik-ISP

Inuvik-ISP is a raw-domain HDR merge and denoise engine for 3840-pixel staggered-HDR Bayer sensors. It takes a long and a short exposure of 10 to 14 bits on one AXI4-Stream port, keeps the long exposure's leading lines in a DRAM ring, merges the two with ghost detection, filters the result in time against a companded reference in DRAM and in space, and delivers 20-bit linear Bayer at two pixels a clock. Everything runs on one 450 MHz clock.

```
 s_axis ──► inu_rx ──long──► inu_stg ring writer ──► inu_mem ◄──AXI4──► DRAM
  (32 b)      │                      ring reader ◄──┘   ▲
              └─short─► inu_stg short FIFO ─► join       │
                                              │ raw pair │
                              inu_rx conditioning        │
                                              │          │
                     inu_stat ◄──tap── inu_mrg           │
                                              │          │
                                         inu_tnr ◄───────┘ reference read and write
                                              │
                                         inu_snr ──► m_axis (40 b, 2 px of 20 b)
 APB4 ◄──► inu_csr ──contexts──► all units;  irq_o
```

## Features

- AXI4-Stream input that is never stalled, with per-exposure line and frame checks, overflow handling and recovery at the next start of frame.
- Stagger of 0 to 64 lines through a 128-slot DRAM ring, pairing of exposures by timing.
- Per-exposure black level and 33-knot linearization, ratio scaling in Q5.8, saturation-aware blend, noise-normalized ghost detection.
- Motion-adaptive temporal filter against a 12-bit companded reference in DRAM, with a global offset of up to ±64 pixels.
- 5x5 same-colour spatial range filter on companded codes.
- Per-frame 256-bin log histogram and 16x9 zone averages, double-buffered.
- APB4 registers, shadowed through three frame contexts, interrupts and error counters.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, shared pieces in `rtl/common`, file list `rtl/inu.f` |
| `dv/` | testbench (`dv/tb`), reference model (`dv/model`), test cases (`dv/tests/cases`), unit testbenches (`dv/unit`) |
| `doc/` | interface, datapath, architecture, verification, design review |
| `syn/` | OpenROAD flow configuration and constraints for ASAP7 |
| `sw/` | C register header |

## Build and test

The test command is `make lint elab test`, which `.ci/run` calls together with the sign-off targets below. It needs Verilator 5, slang, Yosys with `read_slang`, Python 3 with NumPy and a C++ compiler. `.ci/run` installs what is missing and ends with one line `N passed, N failed`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` (with and without assertions) and slang on the three shipped builds |
| `make elab` | Yosys elaboration of the three builds, fails on latches, loops, undriven or multiply driven nets |
| `make test` | unit testbenches, model self-test and every top-level case of `dv/tests/cases` against the reference model |
| `make coverage` | the tests with coverage, line and branch figures of the RTL and the cover points |
| `make formal` | SymbiYosys proofs of the FIFO, contexts, memory master and ring queue (`doc/formal.rst`) |
| `make mutants` | the 30 one-line RTL mutants of `dv/mutants/mutants.tsv` against their tests (`doc/mutants.rst`) |
| `make model` | Rumur model checks of the ring and reference ordering, outside CI (`doc/model_check.rst`) |
| `make synth` | ASAP7 synthesis of the default build with the storage and timing report, outside CI |
| `make pnr` | the OpenROAD flow to a routed layout, outside CI (not yet run, see known issues) |

Builds: the default is `MAX_WIDTH` 3840, `IN_BITS` 12, `MAX_STAGGER` 64. The tests also run (1280, 10, 8) and (4096, 14, 64).

## Measured results

| Target | Requirement | Result | Measured by |
| --- | --- | --- | --- |
| Memory bandwidth, 4K60 line timing at 3,296 pixels, 12 bits, 1 µs, memory at 75% | no input overflow | no overflow | `make test` (`bw_4k60`) |
| Memory bandwidth, 3840 at the densest port timing, memory at 65% | no input overflow | no overflow | `make test` (`bw_3840_dense`) |
| Temporal noise, static scene, blend floor 1/4, spatial filter off | at least 2.4 times after 12 frames | 2.53 | `make test` (`noise_tnr`) |
| Companding error | below 0.25 sigma at every level | worst 0.164 sigma | `make test` (`accuracy`) |
| Merged output RMS error against float64 | below 0.25 sigma at every level | worst below 0.001 sigma | `make test` (`accuracy`) |
| Frame rate at 3840 on one input port | 60 frames a second | 52 (port limit) | see known issues |
| Line storage at 3840 (SRAM macro bits plus flip-flops) | at most 640 kbit | 503.4 kbit (464,896 macro bits in 41 macros, 38,478 flip-flops) | `make synth` |
| Clock, slow corner, after synthesis, before placement | 450 MHz, no negative slack | worst setup slack -48.2 ps, 48 endpoints on one unbuffered net | `make synth` |
| Line and branch coverage of the RTL | 90% | 98.6% lines, 99.4% branches, 19 of 19 cover points | `make coverage` |
| Mutants | 30 drawn, each killed, proved equivalent or waived (at most two) | 25 killed, 4 proved equivalent by eqy, 1 waived | `make mutants` |

The synthesized design has 300,875 cells. The coverage figures are from one run of the whole suite with random initial state.

## Known issues

See `doc/known_issues.rst`.
