# Loge-MMSE

Loge-MMSE is a linear MMSE MIMO detector IP in SystemVerilog for the receiver of a
wideband Wi-Fi access point. It sits between the FFT and channel estimator and the LDPC
decoder. It handles up to 8 receive chains and 4 spatial streams, 4,096 tones per symbol
and 16 resource units per packet, inverts one 4x4 Hermitian matrix and equalizes one tone
per clock, and emits saturating max-log LLRs for BPSK to 4096-QAM. Weights can be reused
across packets behind a channel-change detector.

```
 desc ───► lgm_seq (contexts, roles, banks, data FIFO, credits) ◄──► lgm_csr ◄── APB4, irq_o
             │ estimate jobs          │ data tones
 chest ──► lgm_ingest ─► lgm_gram ─► lgm_inv4 (lgm_inv2) ─► lgm_wgen ─► lgm_wbuf (2 banks)
             │ taps   └── long delay: stored H, read back ──────────────►  │
             └─► lgm_track ─► verdict and 1/alpha to lgm_seq               ▼ weights
 data ───► lgm_seq data FIFO ─────────────────────────────────────► lgm_eq ─► lgm_demap ─► LLR
                                                                              └─► SINR summary
```

## Features

- One clock (533 MHz target on ASAP7), APB4 included, one asynchronous reset and a
  software soft reset of the datapath.
- Per-chain noise whitening, block-floating normalization, Gram matrix with diagonal
  loading, Strassen-type 2x2 block inversion on a 24-bit path, 14-bit weights with one
  exponent per tone, per-stream SINR and unbiasing gain.
- Condition estimate on the unloaded Gram matrix that flags ill-conditioned tones at every
  SNR, and a determinant floor that never raises the reported SINR.
- Max-log LLRs for Gray PAM on each axis, 1 to 12 bits per symbol, clipped so that no LLR
  exceeds what the tone's SINR supports.
- Weight policies: recompute every packet, or reuse over 2 to 16 packets in short-delay or
  long-delay mode (background rebuild), with a detector on correlation, gain and per-chain
  noise.
- Packet tags on all three input streams, framing checks, erasures with reason codes,
  flush, and recovery after malformed packets.
- Registers, sticky flags, 32-bit saturating counters and a level interrupt. The C header
  `sw/lgm_regs.h` is generated from `sw/lgm_regs.csv` by `sw/gen_regs.py`.

The specification starts at `doc/interface.rst` (ports, formats, policy, errors and
resets) and `doc/registers.rst`. The arithmetic is defined bit for bit in the
`doc/arith_*.rst` chapters.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The design, one folder per unit, shared helpers in `rtl/common`, macro simulation models in `rtl/macros`; file lists `rtl/lgm.f` and `rtl/macros.f` |
| `dv/tb/` | Top-level testbench with bus-functional models, scoreboard and monitors |
| `dv/unit/` | Unit testbenches of the shared helpers and of every unit |
| `dv/model/` | Bit-accurate Python reference model, case generator and accuracy script |
| `dv/checkers/` | Bound assertion checkers |
| `dv/formal/` | SymbiYosys proofs |
| `dv/mutants/` | Mutant table and scripts |
| `dv/tests/cases/` | Test cases written by the model's generator |
| `doc/` | Specification and user guide (reStructuredText) |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | Register table, header generator and C header |

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, Verible, Python 3 with NumPy
and GNU Make. The test command is `.ci/run`, which installs what it needs and runs:

| Target | What it does |
|---|---|
| `make lint` | Verible's format check on every RTL file, Verilator `-Wall` and slang on the eight shipped builds (8x4 full size, 2x2 with 16 tones and 2 RUs, 2x2 with one RU, 8x4 with 1,024-tone banks, 4 chains and 3 streams with 32 tones, 3 chains and 1 stream with 16 tones, 1 chain and 1 stream with 16 tones, and 8 chains and 2 streams with 32 tones) |
| `make elab` | Yosys elaboration at full size, the small build and the 1x1 and 8x2 builds, refusing latches, loops, undriven and multiply driven nets |
| `make test` | Model self-test, every unit testbench and the top-level testbench (directed tests and model cases at 2x2 and 8x4, seven random 8x4 seeds with 16 RUs, one random seed each at 2x2 (tags reused as soon as they are free) and at 8x4 with 1,024-tone banks (long-delay windows with framing faults), three seeds at the small build and 8x4 that reuse a tag exactly in its packet's leave cycle and in the cycle after, and model cases, directed tests and random seeds at the small, 4x3, 3x1, 1x1 and 8x2 builds) |
| `make coverage` | The top-level tests built with line and cover-point coverage, checked against 90 % lines and branches per unit |
| `make formal` | SymbiYosys proofs of the sequencer, weight store, equalizer and demapper at 2 chains, 2 streams and 2 RUs, at 16 tones except the bounded erasure task (4 tones) and the latency admission bound (8 tones), then the same properties as concurrent SVA in the sequencer and back-end unit tests under Verilator |
| `make mutants` | The mutant table against the unit testbenches; a mutant is killed only when its test builds and then fails |

CI runs the top-level tests once, under `make coverage`, and the other suites of
`make test` beside it. It prints a closing line `N passed, N failed`. It sizes its jobs
from the cores it may use and caches compiled objects with ccache when it is installed.

Outside CI: `make regress` (two or more random seeds of every profile beyond those that
CI runs, each on its profile's build, or the seeds named in `SEEDS="random_<profile>_<n> ..."`), `make accuracy` (20,000 channels through
the RTL), `make latency`, `make recovery` (cycles to recover after every malformed case),
`make widths` (width sweep on the model), `make units` (each unit through synthesis and
floorplan, `lgm_inv4` by module with each module timed alone), `make synth` (every unit alone at full size, then `lgm_top` linked from their netlists and timed), `make -C syn small` (every unit at the small build), `make pnr` (each unit laid out alone, at a reduced build or as sub-units, the
weight store at 1,024 tones per bank, because the whole design is too large for one
layout run), `make -C syn table RUN=<folder>` (one table of a layout's results) and
`make netlist` (the synthesized small build reset from X in Icarus Verilog, and the
top-level case `small/case/small_backpressure` on the same netlist).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Preprocessing, 4,096 tones at 8x4, first estimate beat to last weight written | 4,500 cycles | 4,190 cycles | `make latency` |
| Equalization and demapping with a sink always ready | 1 tone per clock | 1 tone per clock | `make test` (throughput) |
| Symbol error vs float64, condition number up to 100, worst bin | -40 dB | -44.2 dB | `make accuracy` |
| Per-stream SINR error, condition number up to 100, worst bin | 0.5 dB | 0.04 dB | `make accuracy` |
| Tones flagged, condition number 1,000 and 10,000 | every tone | 100 %, the evenly spread quarter of each bin included (condition number 10: 0 %, 30: 25 %, 100: 100 %) | `make accuracy` |
| LLRs above 10^(1/20) of the float LLR plus 1 LSB | none | 0 of 480,000 | `make accuracy` |
| Worst setup slack before placement, slow corner, `lgm_csr`, `lgm_seq`, `lgm_wbuf` (64 tones), `lgm_ingest`, `lgm_gram`, `lgm_wgen`, `lgm_track`, `lgm_eq` (2 chains), `lgm_demap` | 0 ps | 3 ps (`lgm_wgen`); `lgm_eq` at 2 chains 4 ps after its multiplies took two stages (`make -C syn unit-lgm_eq`) | `make units` |
| Worst setup slack at full size, slow corner, flat units after the floorplan step: `lgm_csr`, `lgm_seq`, `lgm_wbuf` (4,096 tones), `lgm_ingest`, `lgm_demap` | 0 ps | 124 ps (`lgm_csr`, APB address to a counter register) | `make -C syn full-<module>` |
| Worst setup slack at full size by module before resizing, slow corner, `lgm_eq` at 8 chains | 0 ps | 493 ps with the three-stage multiplies; not run again since they took two stages (455,373 cells, above the synthesis size run beside a layout here) | `make -C syn full-lgm_eq` |
| Worst setup slack at full size by module before resizing, slow corner, `lgm_inv4` | 0 ps | 211 ps (P0 diagonal port into the condition estimate's largest-diagonal register); every kept module meets the period alone, least 100 ps; measured before the trace estimate, whose `lgm_inv_cond` at 2 streams keeps 297 ps (`make -C syn unit-lgm_inv_cond`) | `make -C syn full-lgm_inv4` |
| Worst setup slack at full size by module before resizing, slow corner, `lgm_gram` at 8 chains | 0 ps | 215 ps | `make -C syn full-lgm_gram` |
| Worst setup slack at full size by module before resizing, slow corner, `lgm_track` at 8 chains | 0 ps | 246 ps | `make -C syn full-lgm_track` |
| Worst setup slack at full size by module before resizing, slow corner, `lgm_wgen` at 8 chains | 0 ps | 357 ps; every kept module meets the period alone except one weight lane, -5 ps from an input port | `make -C syn full-lgm_wgen` |
| Full design linked from the unit netlists, worst setup slack at WC | 0 ps | no result: all 10 units (4,935,962 cells) and the glue synthesized at full size; the link and timing step was stopped at 15.1 GB | `make synth` |
| Line and branch coverage per unit, top-level tests | 90 % | 11 of 11 units; lowest `lgm_wbuf` branches 93.9 %; every cover point hit | `make coverage` |
| Recovery after malformed input, next packet's descriptor and first estimate beat presented to that beat taken, worst of 81 | 64 cycles | 48 cycles (`wide2_desc_stream_limits`), read from the logs of the CI run's top-level tests | `python3 dv/tb/recovery.py --report-only` (`make recovery` runs the same tests) |
| `.ci/run` wall time with an empty HOME, 533 passed, 0 failed | 30 minutes on 8 cores, well inside 2 hours on 2 | 1,353 s on 8 cores shared with two layouts and an accuracy build (load average 14 to 16); not measured on 2 cores, see the known issues | `.ci/run` |
| Mutants killed by the unit testbenches | 30, at most 2 waived | 39 rows (30 drawn and 9 placed at recent fixes): 35 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Model-free invariant checks (LLR bound and value, erasures, framing, SINR summary, registers) on every top-level run | no violation | none in 258 runs | `make test` |
| Proofs of the sequencer, weight store, equalizer and demapper | pass | 43 of 43: nine tasks proved for every reachable state, four bounded at 28 to 80 cycles, and the eleven covers of the bounded tasks reached within their depth | `make formal` |
| The proof properties as concurrent SVA in Verilator, in the sequencer and back-end unit tests | pass | 54 of 54: 34 sequencer tests, 11 back-end tests and 9 covers reached | `make formal` |
| Synthesized small netlist of this release (887,256 cells, 50 min of synthesis by module) leaves reset from X with every control output known | pass | pass, 10 outputs known over 606 cycles, 128 register reads and a write held through the reset | `make netlist-reset` |
| One top-level case (`small/case/small_backpressure`) on the synthesized small netlist, cells replaced by their Liberty functions | pass | pass, 96 LLR beats and 4 SINR beats equal to the model, 30 min from the netlist | `make netlist-test` |

### Layouts

Each row is one run of `make -C syn layout-<module>` from `syn/config.mk` and
`syn/constraint.sdc` at 533 MHz, with setup at WC and hold at BC. The targets are every net
routed, no router DRC violation and no negative slack.

| Module | Build and why | Cells | Macros | Nets routed | DRC | Setup WNS / TNS, WC | Hold WNS, BC |
|---|---|---|---|---|---|---|---|
| `lgm_csr` | full size | 35,412 | 0 | 33,696 of 33,696 | 0 | 52.1 ps / 0 | 36.8 ps |
| `lgm_eq_chain` | one chain, the repeated module of `lgm_eq` (three-stage multiplies, before the two-stage change) | 14,066 | 0 | 13,392 of 13,392 | 0 | 436.3 ps / 0 | 34.9 ps |
| `lgm_track_decide` | one chain, the window tests of the detector verdict (resumed from global routing after the first run was ended by the host's memory limit) | 16,128 | 0 | 15,644 of 15,644 | 0 | 300.5 ps / 0 | 49.8 ps |
| `lgm_wgen_lane` | one weight lane at full size, the repeated module of `lgm_wgen` | 23,492 | 0 | 22,666 of 22,666 | 0 | 244.5 ps / 0 | 31.0 ps |
| `lgm_wgen_stream` | one stream pipe of `lgm_wgen` at full size | 13,517 | 0 | 12,816 of 12,816 | 0 | 240.6 ps / 0 | 26.3 ps |
| `lgm_demap_llr` | one axis of a stream demapper | 11,314 | 0 | 10,830 of 10,830 | 0 | 225.3 ps / 0 | 49.9 ps |
| `lgm_demap_metric` | positions, metrics and scale of a stream demapper (stages 1 to 7) | 21,473 | 0 | 20,498 of 20,498 | 0 | 218.2 ps / 0 | 49.9 ps |
| `lgm_demap_summary` | SINR summary of the demapper at 4 streams | 21,618 | 0 | 20,535 of 20,535 | 0 | 15.0 ps / 0 | 36.1 ps |

The layouts of `lgm_track_decide`, `lgm_wgen_lane` and `lgm_wgen_stream` were run on the RTL
before this tree's comment and width-name edits of those files.

`lgm_inv4` and `lgm_gram`, `lgm_wgen`, `lgm_track` and `lgm_eq` at 8 chains are timed
by module only, before placement and resizing. `make pnr` has final layouts of the eight
modules in the table above. The runs of `lgm_wbuf` (1,024 tones), `lgm_ingest` and `lgm_seq` (small build) and
`lgm_gram` (one chain, one stream) ended before a routed result, and the other datapath
units are laid out as reduced builds or sub-units that have not all been run (see
`doc/timing.rst` and the known issues).

The accuracy figures come from 20,000 seeded Rayleigh 8x4 channels (25 bins of condition
number and SNR, 800 channels each, every fourth with its weak direction spread evenly over
the four streams) run through the RTL and compared with a float64 MMSE
on the same quantized inputs.

## Known issues

Missed targets, features not built, failing tests and known weaknesses are listed in
`doc/known_issues.rst`.
