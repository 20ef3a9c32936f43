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
  exponent per tone and a row shift per stream, per-stream SINR, and an unbiasing gain
  carried as MSE / (1 - MSE), so that it keeps its precision at high SINR.
- Condition estimate on the unloaded Gram matrix that flags ill-conditioned tones at every
  SNR, and a determinant floor that never raises the reported SINR.
- Max-log LLRs for Gray PAM on each axis, 1 to 12 bits per symbol, clipped so that no LLR
  exceeds what the tone's SINR supports. The LLR scale of every tone is held below a ceiling
  from its bits per symbol (33 dB at 16-QAM to 48 dB at 4096-QAM), and that of an
  ill-conditioned tone is derated by ILL_DERATE and held below 18.1 dB.
- Weight policies: recompute every packet, or reuse over 2 to 16 packets in short-delay or
  long-delay mode (background rebuild), with a detector on correlation, gain, per-chain
  noise, the residual that one complex gain cannot explain and the gain of each stream
  column and quarter band. A reuse packet's SINR is derated for the gain, the noise and the
  residual that the detector measures.
- Packet tags on all three input streams, framing checks, erasures with reason codes,
  flush, and recovery after malformed packets.
- Registers, sticky flags, 32-bit saturating counters and a level interrupt. The C header
  `sw/lgm_regs.h` is generated from `sw/lgm_regs.csv` by `sw/gen_regs.py`.

The specification starts with the [interface specification](doc/interface.rst) (ports,
formats, policy, errors and resets) and [Registers](doc/registers.rst). The arithmetic is
defined bit for bit in the datapath chapters, from
[Shared arithmetic helpers](doc/arith_common.rst) to
[Equalizer and demapper arithmetic](doc/arith_back.rst). The chapters are listed in
[the document index](doc/index.rst).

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
| `make test` | Model self-test, every unit testbench and the top-level testbench (directed tests and model cases at 2x2 and 8x4, eight random 8x4 seeds with 16 RUs (one with data idle stalls), three random seeds at 2x2 (tags reused as soon as they are free, and data idle stalls), one at 8x4 with 1,024-tone banks (long-delay windows with framing faults), three seeds at the small build and 8x4 that reuse a tag exactly in its packet's leave cycle and in the cycle after, model cases, directed tests and random seeds at the small, 4x3, 3x1, 1x1 and 8x2 builds, and the soft-bit probe run after each probe case at 8x4, 1x1 and the small build) |
| `make coverage` | The top-level tests built with line and cover-point coverage, checked against 90 % lines and branches per unit |
| `make formal` | SymbiYosys proofs of the sequencer, weight store, ingest, equalizer and demapper at 2 chains, 2 streams and 2 RUs, at 16 tones except the bounded erasure task (4 tones) and the latency admission bound (8 tones), then the same properties as concurrent SVA in the sequencer and back-end unit tests under Verilator |
| `make mutants` | The mutant table against the unit testbenches. A mutant is killed only when its test builds and then fails. |

CI runs the top-level tests once, under `make coverage`, and the other suites of
`make test` beside it. It prints a closing line `N passed, N failed`. It sizes its jobs
from the cores it may use and caches compiled objects with ccache when it is installed.

These targets run outside CI:

| Target | What it does |
|---|---|
| `make regress` | Two or more random seeds of every profile beyond those that CI runs, each on its profile's build, or the seeds named in `SEEDS="random_<profile>_<n> ..."` |
| `make accuracy` | 20,000 channels through the RTL |
| `make latency` | Preprocessing latency of a 4,096-tone 8x4 packet |
| `make recovery` | Cycles to recover after every malformed case |
| `make widths` | Width sweep on the model |
| `make units` | Each unit through synthesis and floorplan, `lgm_inv4` by module with each module timed alone |
| `make synth` | Every unit alone at full size, then `lgm_top` timed from a timing model of each unit |
| `make -C syn small` | Every unit at the small build |
| `make -C syn small-link` | `lgm_top` at the small build, timed from the unit models |
| `make pnr` | Each unit laid out alone, at a reduced build or as sub-units, and the weight store at 1,024 tones per bank, because the whole design is too large for one layout run |
| `make -C syn table RUN=<folder>` | One table of a layout's results, with setup, hold, recovery and removal at WC and BC |
| `make -C syn same-<module> RUN=<folder>` | The module's layout build synthesized again, failing unless its netlist equals that of the layout run, so that you can tell whether a layout still stands for the RTL |
| `make netlist` | The synthesized small build reset from X in Icarus Verilog, and the top-level case `small/case/small_backpressure` on the same netlist |

## Measured results

Each target is the requirements' figure, and the last column names the make target that
measured it.

| Target | Measured | Result | Make target |
|---|---|---|---|
| Preprocessing of 4,096 tones at 8x4 within 4,500 cycles of the first channel-estimate beat, with no backpressure | 4,190 cycles from the first accepted estimate beat to the last weight word written | Met | `make latency` |
| Equalization and demapping at one tone per clock | 1 tone per clock with the sinks always ready, LLR beats on consecutive cycles | Met | `make test` (`throughput`) |
| Equalized-symbol error against float64 MMSE at most -40 dB and per-stream SINR within 0.5 dB up to condition number 100, on 20,000 seeded i.i.d. Rayleigh 8x4 channels at SNR 0 to 40 dB | -48.6 dB and 0.04 dB in the worst bin, on the RTL | Met | `make accuracy` |
| Every tone flagged above condition number 100 and up to 10,000, and no LLR more than 1 dB above the float model's magnitude (\|L_hw\| <= 10^(1/20) \|L_float\| + 1 LSB) | Every tone of the 1,000 and 10,000 bins flagged, and 0 of 480,000 LLRs above the bound over all bins. The whole condition-100 bin and a quarter of the condition-30 bin are flagged too, and the LLRs of those condition-30 tones are derated (see the known issues). | Met | `make accuracy` |
| Sane soft bits, never overconfident, when channel estimates are singular, saturated, stale or malformed | The soft-bit probes check every LLR of a packet against 10^(1/20) of the float64 MMSE LLR of the channel it was sent through, plus 1 LSB. Full-scale, masked, zero-noise, rank-one and singular channels pass at the reset registers. Reuse packets are demapped with their SINR derated for the gain, the noise and the residual that the detector measures. A gain step to 0.72 H and a noise rise of 1.88 times pass at 8x4 and at one chain without a trip (`probe_reuse_gain_step_*`, `probe_reuse_noise_rise_*`, `probe_reuse_gain_control_*`, `probe_reuse_clean_*`), and so do reuse packets of an unchanged channel whose estimates carry independent errors of n/16 per entry, and packets whose unused stream columns carry other values, with no LLR over (`probe_reuse_estimate_error_*`, `probe_reuse_unused_columns_*`). A change of the channel's shape trips the detector's residual or cell test, so a gain step to 0.72 on one stream or on tones 8 to 15 and a new channel mixed in at 5 % are erased with reason 8 in every seed at 8x4, at one chain and at the small build (`probe_reuse_column_step_*`, `probe_reuse_band_step_*`, `probe_reuse_mix_*`, `probe_reuse_one_stream_step_small`, `probe_reuse_half_band_step_small`), and the four stale probes pass with no LLR over. Beside two equal full-scale columns and beside a column that is a turned 0.7 copy of another, flagged or not, every LLR lies within the bound (`probe_equal_full_*`, `probe_collinear_*`), because every stream keeps 14 weight bits under its own row shift, the unbiasing gain is carried as MSE / (1 - MSE) (`probe_collinear_gain_fraction_8x4`, `probe_copy_full_tone_8x4`), and every tone's LLR scale is held below the ceiling of its constellation. Model draws of 1,024 packets beside a turned copy at 0.7 and 0.99 and two equal columns, at 20 to 40 dB with 2 to 12 bits, leave no LLR over the bound. The bound is missed, in listed cases, beside three near-collinear columns at ILL_DERATE 0x80 and above (`probe_triple_*`), at LLR_SCALE above 0x0100 or with estimate entries below RMS 2^-6 of full scale (`probe_sweep_*`), and next to decision boundaries in reuse packets whose estimates carry errors or whose channel drifts inside the windows (`probe_reuse_8x4_*`, three `probe_stale_*_8x4_*` cases), and reuse packets whose estimates carry errors above about n_min/8 per entry at four streams trip (see the known issues). | Met at the reset registers for fresh estimates of RMS 2^-6 and above, missed in the listed cases | `make test` (`8x4/probe/*`, `one/probe/*`, `small/probe/*`), `python3 dv/model/probe_collinear.py` |
| Every malformed-input case of the test plan flagged and counted, and processing resumed within 64 cycles of the next start of packet | Each of the 14 malformed types was reached in the top-level runs and checked against FLAGS and CNT_MALFORMED. Type 10 in `reason_overlap` and types 11 and 12 of a timed-out packet are checked as a range, because the specification leaves them open. After a short-delay window packet Nw whose new bank is not clean, the clean packet that follows was taken 48 cycles after it was presented (`recover_unclean_window_one`, `_8x4`, and `_e2e` at 4,096 tones). After every other malformed case without a wait for a bank or a context, it was taken within 48 cycles (`wide2_desc_stream_limits`). The next packet waits longer when it cannot start at once: 130 cycles between back-to-back recompute packets whose banks are both still read (`recover_index_error_recompute_one` and `_2x2`, the same as their clean controls), and 105 cycles when a flush waits for the running builds (`recover_unclean_flush`). See the known issues for these and further cases. | Missed (130 cycles) | `make test`, `make recovery` (`python3 dv/tb/recovery.py --report-only` reads existing logs) |
| One 533 MHz clock on ASAP7 for the whole subsystem, APB included | One clock, `clk` (1,876 ps), APB included. No whole-design slack exists, because the link and timing step of `make synth` was stopped at 15.1 GB after all 10 units (4,935,962 cells) and the glue were synthesized. Every unit alone meets the period at WC before placement, least 3 ps (`lgm_wgen` at 2 chains) at the unit timing sizes and 140 ps (`lgm_seq`) at full size. The 2-chain `lgm_wgen` and `lgm_track` figures and every full-size figure except those of `lgm_csr`, `lgm_ingest`, `lgm_wbuf` and `lgm_wgen` predate later RTL changes, among them the full-size `lgm_seq` (hold rule, derate and idle status), `lgm_inv4` (trace estimate), `lgm_track` (derate loop and residual test), `lgm_demap` (LLR ceiling) and the 8-chain `lgm_eq` (two-stage multiplies and derate) (Synthesis and timing, Unit timing and Full design). The small build (831,294 cells), linked from unit timing models under the present constraints, meets setup with 35 ps and hold with 21 ps before placement (476 ps setup and 38 ps hold from unit to unit), and its reset from the synchronizer meets recovery with 437.9 ps and removal with 139.0 ps at every unit (Synthesis and timing, Small build). | Met at the small build, not measured at full size | `make synth`, `make units`, `make -C syn small-link` |
| Every complex multiply in two stages and every adder tree one 32-bit add per stage | Every complex multiply takes two stages except the 24x24 and 24x25 multiplies of the 24-bit inversion path in `lgm_inv4`, which keep the three-stage split form that the design review chose for that path (First review, row 10). No datapath stage adds more than 32 bits except the final add of a two-stage complex multiply (33 to 37 bits) and the 35-bit join of the equalizer's gain product, each one carry chain and not an adder tree. | Missed for the 24-bit inversion path | None, read from the RTL stage widths (Synthesis and timing, Wide adds in the back end and Block inversion) |
| Proof of tone conservation and order at 2 chains, 2 streams, 16 tones and 2 RUs, with its depth | `order` (six properties) and the back-end order and conservation proved by k-induction at k = 3 | Met | `make formal` |
| Proof of bank exclusivity at the same size, with its depth | `bank_wbuf` proved by PDR for any command sequence, and `bank_system` by k-induction at k = 4 | Met | `make formal` |
| Proof of erasure of flagged tones at the same size, with its depth | `erase_reason` and `erase_zero` proved at k = 3, `erase_flush` by PDR and `erase_desc_error` at k = 5. The bounded `erase` task also passes 28 cycles at 4 tones. | Met | `make formal` |
| Proof of recovery after malformed packets at the same size, with its depth | `recover_bound` (the next packet's job taken within 64 cycles, counted only in cycles in which earlier jobs are done, a bank is free and no build runs) holds for 80 cycles from reset and is not proved for every reachable state. Its covers reach a clean tone after a malformed packet in cycle 23. | Met to 80 cycles | `make formal` |
| Proof of a latency bound with no backpressure at the same size, with its depth | `latency_credit`, `latency_issue` and `latency_tone` proved at k = 5. `latency_admit` (a ready head tone admitted within 16 cycles) holds for 40 cycles at 8 tones only, because a bounded proof must hold a whole packet. A 16-tone run outside `make formal` found no counterexample in cycles 1 to 49. | Missed at 16 tones | `make formal` |
| CI runs lint, elaboration and the tests | 927 passed, 0 failed. The 106 tests that `dv/known_issues.txt` lists (six recovery cases and 100 soft-bit probes, each failing with its listed count) were reported as known. The model-free invariant checks (LLR bound and value, erasures, framing, SINR summary, STATUS.IDLE, registers) run in every top-level run. | Met | `.ci/run` (`make lint`, `make elab`, `make test`) |
| Coverage of 90 % of lines and of branches | 11 of 11 units, lowest `lgm_wbuf` branches at 94.2 %, every cover point hit, 607 top-level runs passed and 106 reported as known, in the CI run of this tree | Met | `make coverage` |
| 30 mutants, at most two waived | 60 rows (42 drawn, 18 placed at recent fixes and new logic), of which 53 killed, 5 proved equivalent (m03, m23, m43, m49, m50) and 2 waived (m06, m18) | Met | `make mutants` |
| CI in about half an hour, and well inside two hours on 2 cores | 3,066 s with an empty HOME on 8 cores, 927 passed, 0 failed, on a clean clone of this tree while other jobs held the host at a load of 12 to 30. An earlier tree with fewer tests took 1,060 s alone on 8 cores and another 2,526 s on 2 cores (`taskset -c 0,1`). | Not measured alone on this tree | `.ci/run` |
| `make pnr` with the weight store at 1,024 tones | No routed weight store. `lgm_wbuf` at 1,024 tones had three runs, the best at -178.6 ps setup slack after placement. Thirty-five modules are routed under the present constraints with no violation and positive slack at both corners. `lgm_seq_data` misses setup at WC by 15.0 ps and hold at BC by 15.6 ps after two runs, `lgm_seq_issue` has two router violations after two runs (see Layouts). | Missed | `make pnr` |

`make formal` ended with 46 passed, 0 failed, and its run of the same properties as
concurrent SVA in the sequencer and back-end unit tests with 69 passed, 0 failed. Beyond
these targets, the small netlist (887,256 cells) leaves reset from X with
every control output known (`make netlist-reset`), and the top-level case
`small/case/small_backpressure` passes on it with the cells replaced by their Liberty
functions (`make netlist-test`). That netlist predates the two-stage equalizer multiplies, the
trace estimate of the condition, the P0 diagonals without the loading floor and the PIVOT_LIMIT
reset of 2,048 (see the known issues).

### Layouts

Each row is one run of `make -C syn layout-<module>` from `syn/config.mk` and
`syn/constraint.sdc` at 533 MHz, with setup and hold at both corners (WC and BC), recovery
counted in setup and removal in hold. The targets are every net routed, no router DRC
violation and no negative slack.

Every input is driven by a `BUFx2_ASAP7_75t_R` and every output drives 10 fF. Inputs arrive
up to 30 % of the period after the clock and may change right after it, and outputs are valid
30 % before the next clock and hold until it. The sub-units that `LGM_SUBUNITS` in
`syn/config.mk` names are fed from registers of their unit, so their inputs arrive 10 % after
the clock. The parts of `lgm_seq` take unit ports and keep the 30 % share, except the inputs of
`lgm_seq_bind` and `lgm_seq_ctx` that come from registers of other parts
(`LGM_REGISTERED_INPUTS`), which take 10 %. A unit's `rst_ni` is timed as an input, with recovery and removal
at every clear pin, and only the `rst_ni` of `lgm_top` is a false path. The rows marked
"previous constraints" were measured with ports that had no driver or load, the reset input cut
by a false path and a minimum output delay of +5 %, and their hold at WC and setup at BC were
not reported.

| Module | Build and why | Cells | Macros | Nets routed | DRC | Setup WNS / TNS, WC | Hold WNS, WC | Setup WNS / TNS, BC | Hold WNS, BC |
|---|---|---|---|---|---|---|---|---|---|
| `lgm_recip` | reciprocal of `lgm_inv2` at 24 bits, present constraints | 5,124 | 0 | 4,786 of 4,786 | 0 | 600.4 ps / 0 | 34.1 ps | 1,264.4 ps / 0 | 24.7 ps |
| `lgm_inv_scale_entry` | one repeated entry of `lgm_inv_scale` and `lgm_inv2` at 24 bits, present constraints | 8,496 | 0 | 7,988 of 7,988 | 0 | 448.4 ps / 0 | 64.0 ps | 1,051.2 ps / 0 | 12.7 ps |
| `lgm_inv_norm` | normalizer of `lgm_inv_kg` and `lgm_inv_scale`, its largest set, present constraints | 6,778 | 0 | 6,757 of 6,757 | 0 | 664.0 ps / 0 | 29.0 ps | 939.1 ps / 0 | 17.2 ps |
| `lgm_inv_sub` | block difference at 24 bits, present constraints | 9,586 | 0 | 9,137 of 9,137 | 0 | 790.2 ps / 0 | 42.0 ps | 1,217.4 ps / 0 | 9.3 ps |
| `lgm_inv_cancel` | cancelled pivot test at 24 bits, present constraints | 1,461 | 0 | 1,437 of 1,437 | 0 | 821.2 ps / 0 | 27.7 ps | 1,255.4 ps / 0 | 43.8 ps |
| `lgm_inv_delay_ram` | short RAM of the block path, the widest (697 bits, 13 deep), present constraints; recovery 1,219.3 / 1,207.9 ps and removal 28.1 / 71.5 ps at WC / BC | 4,716 | 16 | 5,331 of 5,331 | 0 | 963.0 ps / 0 | 28.1 ps | 1,078.1 ps / 0 | 32.5 ps |
| `lgm_wgen_stream` | one stream pipe of `lgm_wgen` at full size, with the gain field of row shift and c code, present constraints | 14,638 | 0 | 13,915 of 13,915 | 0 | 33.5 ps / 0 | 75.7 ps | 763.8 ps / 0 | 25.6 ps |
| `lgm_track_derate` | derate of the detector verdict, eight chains through one reciprocal, present constraints | 9,060 | 0 | 8,741 of 8,741 | 0 | 413.8 ps / 0 | 55.5 ps | 1,080.2 ps / 0 | 27.5 ps |
| `lgm_demap_llr` | one axis of a stream demapper, present constraints | 11,315 | 0 | 10,832 of 10,832 | 0 | 256.3 ps / 0 | 47.7 ps | 958.0 ps / 0 | 27.4 ps |
| `lgm_gram` | one chain and one stream, present constraints (second run, hold repaired to 40 ps); recovery 1,133.3 / 1,143.9 ps and removal 138.1 / 142.8 ps at WC / BC | 24,821 | 0 | 23,714 of 23,714 | 0 | 145.1 ps / 0 | 74.5 ps | 1,052.6 ps / 0 | 8.2 ps |
| `lgm_eq_chain` | one chain, with the two-stage multiplies, present constraints | 13,558 | 0 | 12,919 of 12,919 | 0 | 161.3 ps / 0 | 55.6 ps | 922.8 ps / 0 | 8.1 ps |
| `lgm_inv_hp_part` | one of the four repeated parts of `lgm_inv_hp` at 24 bits, present constraints | 17,759 | 0 | 17,105 of 17,105 | 0 | 16.5 ps / 0 | 60.6 ps | 651.8 ps / 0 | 6.6 ps |
| `lgm_demap_metric` | positions, metrics, scale and LLR ceilings of a stream demapper (stages 1 to 7), present constraints | 22,092 | 0 | 21,114 of 21,114 | 0 | 200.5 ps / 0 | 70.7 ps | 940.8 ps / 0 | 15.8 ps |
| `lgm_track_residual` | residual test and bins of the detector verdict at full size, present constraints | 28,251 | 0 | 27,271 of 27,271 | 0 | 213.4 ps / 0 | 83.1 ps | 940.3 ps / 0 | 15.4 ps |
| `lgm_track_scale` | energy scaling of the detector verdict and its reciprocal, present constraints | 31,524 | 0 | 30,408 of 30,408 | 0 | 214.2 ps / 0 | 91.2 ps | 944.1 ps / 0 | 6.6 ps |
| `lgm_track_decide` | one chain, the window tests, the residual and cell trips and the derate product of the detector verdict, present constraints; recovery 1,209.3 / 1,192.2 ps and removal 81.5 / 104.6 ps at WC / BC | 16,983 | 0 | 16,505 of 16,505 | 0 | 159.3 ps / 0 | 78.9 ps | 915.3 ps / 0 | 18.0 ps |
| `lgm_seq_desc` | descriptor intake of `lgm_seq` at the small build, present constraints; recovery 1,227.2 / 1,247.1 ps and removal 65.0 / 52.5 ps at WC / BC | 7,929 | 0 | 9,690 of 9,690 | 0 | 100.4 ps / 0 | 51.0 ps | 442.2 ps / 0 | 40.6 ps |
| `lgm_seq_bind` | bank binder of `lgm_seq` with `lgm_seq_bank` at the small build, inputs from registers of other parts at 10 %, present constraints (second run); recovery 936.9 / 1,092.7 ps and removal 55.6 / 73.2 ps at WC / BC | 13,118 | 0 | 15,529 of 15,529 | 0 | 50.7 ps / 0 | 55.6 ps | 437.9 ps / 0 | 20.3 ps |
| `lgm_csr` | full size, with the APB decode registered in the setup phase, present constraints; recovery 664.6 / 875.6 ps and removal 130.3 / 153.8 ps at WC / BC | 40,295 | 0 | 38,612 of 38,612 | 0 | 152.0 ps / 0 | 88.3 ps | 610.1 ps / 0 | 0.9 ps |
| `lgm_seq_data` | data FIFO of `lgm_seq` at the small build, present constraints, misses setup at WC and hold at BC (second run); recovery 996.6 / 983.3 ps and removal 143.4 / 239.2 ps at WC / BC | 20,128 | 24 | 19,047 of 19,047 | 0 | -15.0 ps / -43.4 | 95.1 ps | 371.4 ps / 0 | -15.6 ps |
| `lgm_inv2_det` | `lgm_inv2` up to the reciprocal operand at 24 bits, its largest part, present constraints (second run, hold repaired to 40 ps) | 13,324 | 0 | 12,699 of 12,699 | 0 | 22.4 ps / 0 | 66.5 ps | 639.2 ps / 0 | 16.5 ps |
| `lgm_inv_cond` | condition estimate of `lgm_inv4` at one stream, present constraints (second run, hold repaired to 40 ps) | 24,006 | 0 | 22,830 of 22,830 | 0 | 242.1 ps / 0 | 73.8 ps | 1,007.5 ps / 0 | 22.8 ps |
| `lgm_ingest` | small build, because the full unit holds 175,000 cells, with the detector tap after the RU lookup, present constraints (hold repaired to 60 ps); recovery 824.2 / 948.3 ps and removal 145.6 / 176.2 ps at WC / BC | 42,822 | 0 | 41,562 of 41,562 | 0 | 60.2 ps / 0 | 91.6 ps | 398.7 ps / 0 | 27.6 ps |
| `lgm_seq_issue` | issue stage of `lgm_seq` at the small build, present constraints, two router violations (second run, core at 30 %); recovery 1,202.1 / 1,192.8 ps and removal 78.3 / 98.6 ps at WC / BC | 8,134 | 0 | 8,055 of 8,055 | 2 | 393.6 ps / 0 | 59.8 ps | 836.6 ps / 0 | 20.1 ps |
| `lgm_wgen_lane` | one weight lane at full size, the repeated module of `lgm_wgen`, present constraints | 23,593 | 0 | 22,770 of 22,770 | 0 | 243.8 ps / 0 | 85.8 ps | 952.6 ps / 0 | 19.9 ps |
| `lgm_demap_summary` | SINR summary of the demapper at 4 streams, present constraints; recovery 933.7 / 1,046.5 ps and removal 85.6 / 121.9 ps at WC / BC | 21,683 | 0 | 20,601 of 20,601 | 0 | 15.4 ps / 0 | 83.7 ps | 630.4 ps / 0 | 13.9 ps |
| `lgm_eq_stream` | one stream lane over two chains, so that the add tree over the chains is kept, with the one scaling of the tone exponent, the row shift and the gain 1 + c, present constraints | 28,707 | 0 | 27,619 of 27,619 | 0 | 50.6 ps / 0 | 91.0 ps | 843.7 ps / 0 | 15.8 ps |
| `lgm_inv_kg_entry` | one of the four repeated entries of `lgm_inv_kg` at 24 bits, present constraints (second run, setup repaired to 30 ps) | 27,190 | 0 | 26,128 of 26,128 | 0 | 16.3 ps / 0 | 79.2 ps | 605.0 ps / 0 | 14.8 ps |
| `lgm_wgen_weights` | weight products, row shifts and quantization of `lgm_wgen` at one chain and one stream, present constraints | 16,546 | 0 | 15,837 of 15,837 | 0 | 0.6 ps / 0 | 75.9 ps | 622.9 ps / 0 | 19.8 ps |
| `lgm_seq_ctx` | slot state, admission, credits, flush, events and status of `lgm_seq` at the small build, present constraints; recovery 958.1 / 1,100.2 ps and removal 61.6 / 83.3 ps at WC / BC | 6,304 | 0 | 6,695 of 6,695 | 0 | 92.9 ps / 0 | 47.2 ps | 399.4 ps / 0 | 25.1 ps |
| `lgm_seq_snap` | descriptor and threshold snapshots of `lgm_seq` at the small build, present constraints | 8,487 | 0 | 8,385 of 8,385 | 0 | 522.9 ps / 0 | 55.8 ps | 841.5 ps / 0 | 22.7 ps |
| `lgm_seq_tables` | RU table snapshots of `lgm_seq` at the small build, present constraints | 14,233 | 0 | 14,042 of 14,042 | 0 | 562.2 ps / 0 | 53.6 ps | 809.3 ps / 0 | 17.4 ps |
| `lgm_track_ref` | input registers, job state and reference RAMs of the detector sums at one chain and one stream, present constraints (hold repaired to 60 ps); recovery 1,131.7 / 1,137.1 ps and removal 116.9 / 130.1 ps at WC / BC | 22,523 | 0 | 21,608 of 21,608 | 0 | 524.0 ps / 0 | 110.0 ps | 928.2 ps / 0 | 28.6 ps |
| `lgm_track_lane` | lane products and chain trees of the detector sums at one chain and one stream, present constraints (hold repaired to 60 ps) | 16,924 | 0 | 16,177 of 16,177 | 0 | 93.0 ps / 0 | 103.2 ps | 870.3 ps / 0 | 34.6 ps |
| `lgm_track_total` | job, cell and active-sample sums of the detector at one stream, inputs from registers of `lgm_track_ref` and `lgm_track_lane` at 10 %, present constraints (hold repaired to 60 ps); recovery 1,013.5 / 1,089.4 ps and removal 104.8 / 120.2 ps at WC / BC | 23,735 | 0 | 22,803 of 22,803 | 0 | 575.8 ps / 0 | 99.3 ps | 1,089.4 ps / 0 | 35.0 ps |
| `lgm_track_cell_cut` | common cut, job sums and limit product of the cell test of the detector verdict at four streams, present constraints | 8,276 | 0 | 9,302 of 9,302 | 0 | 524.2 ps / 0 | 53.0 ps | 1,015.0 ps / 0 | 28.7 ps |
| `lgm_track_cell_band` | one band lane of the cell test of the detector verdict at four streams, inputs from registers of the detector at 10 %, present constraints | 22,669 | 0 | 22,155 of 22,155 | 0 | 183.7 ps / 0 | 76.4 ps | 931.0 ps / 0 | 19.7 ps |

`make pnr` has thirty-five modules routed under the present constraints, each with no router
violation and positive setup and hold slack at both corners, and those with clear pins also
with positive recovery and removal slack. `lgm_seq_data` misses setup at WC by 15.0 ps and
hold at BC by 15.6 ps after two runs, and `lgm_seq_issue` has two router violations after two
runs. `lgm_wbuf` at 1,024 tones and the small build of `lgm_seq` (52,416 cells placed) are not
laid out, because their placed size is above one run on this host. `lgm_seq` is laid out as its
parts instead, which hold every cell of the unit, and so are the detector's sums unit
(`lgm_track_ref`, `lgm_track_lane` and `lgm_track_total`) and its cell test
(`lgm_track_cell_cut` and one of the four identical `lgm_track_cell_band` lanes, because the
whole `lgm_track_cells` synthesized to 93,754 cells). The wrappers `lgm_wgen`, `lgm_eq`,
`lgm_track`, `lgm_track_verdict` and `lgm_track_cells` hold little logic of their own beside
their parts and are not laid out whole. Each row was run from the commit of the tree that holds
its module's present RTL and constraints (see Synthesis and timing, Layout).

The accuracy figures come from 20,000 seeded Rayleigh 8x4 channels (25 bins of condition
number and SNR, 800 channels each, every fourth with its weak direction spread evenly over
the four streams) run through the RTL and compared with a float64 MMSE
on the same quantized inputs.

## Known issues

Missed targets, features not built, failing tests and known weaknesses are listed in
[Known issues](doc/known_issues.rst).
