Verification
============

The block is verified at three levels. The reference model, the case
generator and the top-level testbench are written from this
specification without reference to the RTL bodies, and the expected
values come from the model or from float64, never from the design.

================================= ===================================================================
Level                             Contents
================================= ===================================================================
Unit testbenches (``dv/unit/``)   Shared helpers, ``lgm_csr``, ``lgm_seq`` with ``lgm_wbuf``,
                                  ``lgm_ingest`` with ``lgm_gram``, ``lgm_inv4``, ``lgm_wgen``,
                                  ``lgm_track``, ``lgm_eq`` with ``lgm_demap``, each self-checking
Top-level testbench (``dv/tb/``)  Bus-functional models of the channel estimator, the FFT and an LLR
                                  sink with random TREADY, an APB master, a scoreboard against the
                                  model's case files, monitors on the bank writes and equalized
                                  symbols, a cycle watchdog, random initial state, and every unit
                                  checker bound. Directed tests (registers, resets in mid-traffic,
                                  a soft reset with the LLR beat held, malformed descriptors, flush,
                                  data idle timeout, long-delay trips against the build,
                                  throughput, conservation, latency, requests that meet in one
                                  cycle, accesses in the first cycle after each reset, ENABLE
                                  cleared and DATA_TIMEOUT written with packets open, ENABLE
                                  cleared and set at packet boundaries, reuse packets that fall
                                  back to compute-now in short- and long-delay windows,
                                  ``rst_ni`` inside a soft reset, a flush and an APB access, the
                                  interrupt of every flag, every counter at saturation, both
                                  resets inside reuse windows) and the
                                  model cases run at 2x2 with one RU and at 8x4. Random seeds
                                  run many packets against the model at 8x4 with 16 RUs, at 2x2
                                  with one RU, at 8x4 with 1,024-tone banks and at the builds of
                                  other sizes
Proofs (``dv/formal/``)           SymbiYosys on ``lgm_seq`` with ``lgm_wbuf``, on ``lgm_ingest`` and
                                  on ``lgm_eq`` with ``lgm_demap``, at 2 chains, 2 streams, 16 tones
                                  and 2 RUs (:doc:`formal`)
Mutants (``dv/mutants/``)         60 one-line faults, 30 drawn across the units, 12 drawn on the
                                  newest logic and 18 placed on recently changed logic, each run
                                  against its unit's testbench
================================= ===================================================================

Test commands are listed in the README. ``dv/run_tests.py`` runs the model
self-test, the unit testbenches and the top-level testbench and prints one
closing count. A test that is listed in ``dv/known_issues.txt`` is
reported as known and does not fail the run (:doc:`known_issues`), as long
as it ran and, for a probe, went over the bound by the listed count.

Builds of other sizes
---------------------

Every unit builds only the lanes of its chains and streams, so four builds
of other sizes run beside the shipped ones to check the trimmed boundaries.

========= ====== ======= ===== === ========== ==========================================
Build     Chains Streams Tones RUs Bank tones What it reaches
========= ====== ======= ===== === ========== ==========================================
``odd3``  4      3       32    4   32         Block inversion with a partly built D
                                              block, 3-stream RUs
``odd1``  3      1       16    2   16         2x2 inversion with one stream and an odd
                                              chain count
``one``   1      1       16    2   16         One chain, so every chain-mask bit but
                                              bit 0 lies outside the build
``wide2`` 8      2       32    4   32         Every chain with at most two streams, so
                                              an RU of 3 or 4 streams is a descriptor
                                              error with all chains active
========= ====== ======= ===== === ========== ==========================================

``make lint`` checks all four with Verilator and slang, and ``make elab``
elaborates ``one`` and ``wide2`` with yosys beside the full and small
builds. ``make lint`` also passes a build of 2 chains and 4 streams to
both tools and fails unless each refuses it with the ``NUM_STREAMS``
message of ``lgm_top``. ``run.py`` runs the model cases below on each build (named after
the build, for example ``one_recompute``) and the random seeds
``random_odd3_1``, ``random_odd3_11``, ``random_odd3_12``,
``random_odd1_1``, ``random_one_1`` and ``random_wide2_1``. The random
profiles draw every policy, framing errors and zero noise variances, with
masked chains driven near full scale on the builds of more than one chain.
The directed ``csr`` and ``conservation`` tests run on all four builds,
``malformed`` on ``odd3``, ``one`` and ``wide2``, ``flush`` on ``one`` and
``wide2``, ``flush_desc_error`` on ``one``, ``wide2`` and ``small``, and
``hard_reset``, ``flush_leftover`` and ``contexts_timing`` on ``one``, and
``reset_verdict``, ``reset_held`` and ``idle_build`` on ``one`` and 2x2. The ``malformed`` test sends packets of 24
tones and the ``flush`` test a packet of 64 tones, or MAX_TONES when that
is smaller.

============================ ==============================================================
Case                         Stimulus
============================ ==============================================================
``recompute``                Two packets over RUs of every stream count of the build and an
                             uncovered tail
``bits_mixed``               Bits per symbol 1 to 12 spread over the RUs of 3 packets on the
                             4-RU builds or 6 on the 2-RU builds, two tables of the 2-RU
                             builds rewritten between packets
``short_delay``              Nw = 2 windows with a handover, and a channel jump that trips
``long_delay``               Nw = 4 windows with two background builds, and a 6 dB noise rise
                             on the highest built chain alone that trips
``desc_streams_over_build``  An RU of NUM_STREAMS + 1 streams with every chain active, which
                             is a descriptor error, between two clean packets
``desc_chain_mask_outside``  A chain mask with only the chains at and above NUM_CHAINS, which
                             is a descriptor error, between two clean packets (not on
                             ``wide2``, which has no chain outside)
``desc_stream_limits``       ``wide2`` only. RUs of 4 streams with all chains active and of 2
                             streams with chain 7 alone, both descriptor errors, between
                             clean packets, one of them with 2-stream RUs on chains 0 and 7
``chain_masked``             Chain 1 masked while its estimates and data run near full scale
                             (not on ``one``)
``unbuilt_lanes``            Live values on every chain and stream lane outside the build,
                             with every chain-mask bit set
``backpressure``             LLR sink 30 % ready, SINR sink 40 % ready and 30 % source gaps
============================ ==============================================================

Tag reuse at the leave cycle
----------------------------

A descriptor finds its tag in use when it is accepted in or before the
leave cycle L of the newest packet with that tag, and it is a clean
packet from L + 1 (interface specification, Packets, tags and order).
The directed test ``tag_release`` sweeps one descriptor across L for
each of the three conditions that set L. The random profiles
``tag_leave_small`` (small build) and ``tag_leave_8x4`` (8x4 with 16 RUs)
reuse tags at the same boundary in mixed traffic of every policy, with
light framing errors, an LLR sink 30 to 70 % ready and estimates running
ahead of the data.

In these profiles about half the descriptors repeat the tag of one of
the three packets before them. The case lists each of them with the side
of L on which it must be accepted, and the model expects a tag-in-use
error exactly for those placed in L (model guide, Tags at the leave
cycle). The testbench takes L from the invariant checker, which follows
every packet to its leave cycle from the ports alone. It places a
descriptor for L by holding the LLR sink on the packet's second-to-last
beat and presenting the descriptor in the cycle after the sink takes
it, and a descriptor for L + 1 in the cycle after the checker sees the
packet leave (top-level testbench guide, Timed descriptors). The LLR
scoreboard then requires every data tone of a descriptor placed in L to
leave with reason 3, the counters require CNT_MALFORMED type 3 to count
it, and the invariant checks require FLAGS.DESC_ERROR. A run fails when
a descriptor lands on the wrong side of L or when no descriptor was
taken exactly in L or exactly in L + 1.

The seeds ``random_tag_leave_small_1``, ``random_tag_leave_small_2`` and
``random_tag_leave_8x4_1`` run in CI, in 0.4 s, 0.4 s and 3.2 s of
simulation (7,029 to 17,049 cycles of traffic).

With ``dv/tb/run.py --jobs 2 --build-jobs 2``, the three CI seeds,
``tag_release`` at the small build, 2x2 and 8x4 and
``random_tag_reuse_1`` at 2x2 all passed on this tree. The seeds
``random_tag_leave_small_1`` to ``random_tag_leave_small_20``,
``random_tag_leave_8x4_1`` to ``random_tag_leave_8x4_6`` and
``random_tag_reuse_2`` to ``random_tag_reuse_4`` were also run on the same
builds and all passed. Their 579 timed descriptors were taken as
follows.

====================================================== ========== ====================== ==========
Descriptor                                             Count      Taken in               Outcome
====================================================== ========== ====================== ==========
Placed in L                                            165        L                      Tag in use
Repeating at once the tag of the timed descriptor      52         Before L               Tag in use
before it
Placed in L + 1                                        362        L + 1 (361), later (1) Clean
====================================================== ========== ====================== ==========

In every descriptor taken in L or L + 1, L was set by the packet's last
LLR beat, because the estimates run ahead of the data. The estimate end
and the packet before set L only in ``tag_release``. No seed stopped at
the watchdog.

Random regression
-----------------

``make regress`` runs the seeds in ``SEEDS`` of the Makefile, at least two
of every random profile beyond the seeds that CI runs, each on the build
that its profile names. Each seed is checked against the model's LLR
beats, SINR-summary beats and counters, as the seeds of CI are. The
testbench is compiled at Verilator's default C++ optimization with two
jobs per build, and two seeds run at a time.

All 46 seeds passed on this tree, in 0.2 to 20 s of wall time each
(``random_wide_packets_1`` the longest). In the first run of
``make regress`` the host's out-of-memory handler ended the compiler of
the ``odd3`` build while two layout runs held about 21 GB of the 24 GB,
so the two ``odd3`` seeds were run again with
``make regress SEEDS="random_odd3_2 random_odd3_3"``. Every build took 17
to 25 minutes at this optimization, because the testbench top becomes one
C++ file of about 9.5 MB at every size.

============================= ==================== ======= ======
Seed                          Profile              Packets Result
============================= ==================== ======= ======
``random_mixed_policies_2``   ``mixed_policies``   60      pass
``random_mixed_policies_3``   ``mixed_policies``   60      pass
``random_long_delay_2``       ``long_delay``       60      pass
``random_long_delay_3``       ``long_delay``       60      pass
``random_mixed_rus_2``        ``mixed_rus``        40      pass
``random_mixed_rus_3``        ``mixed_rus``        40      pass
``random_backpressure_2``     ``backpressure``     50      pass
``random_backpressure_3``     ``backpressure``     50      pass
``random_wide_packets_1``     ``wide_packets``     16      pass
``random_wide_packets_2``     ``wide_packets``     16      pass
``random_framing_errors_2``   ``framing_errors``   50      pass
``random_framing_errors_3``   ``framing_errors``   50      pass
``random_corners_1``          ``corners``          50      pass
``random_corners_2``          ``corners``          50      pass
``random_handovers_1``        ``handovers``        50      pass
``random_handovers_2``        ``handovers``        50      pass
``random_handovers_3``        ``handovers``        50      pass
``random_handovers_6``        ``handovers``        50      pass
``random_saturation_2``       ``saturation``       40      pass
``random_saturation_3``       ``saturation``       40      pass
``random_aborted_builds_2``   ``aborted_builds``   40      pass
``random_aborted_builds_3``   ``aborted_builds``   40      pass
``random_tag_leave_8x4_2``    ``tag_leave_8x4``    30      pass
``random_tag_leave_8x4_3``    ``tag_leave_8x4``    30      pass
``random_data_stall_8x4_2``   ``data_stall_8x4``   30      pass
``random_data_stall_8x4_3``   ``data_stall_8x4``   30      pass
``random_ld_faults_2``        ``ld_faults``        50      pass
``random_ld_faults_3``        ``ld_faults``        50      pass
``random_tag_reuse_2``        ``tag_reuse``        60      pass
``random_tag_reuse_3``        ``tag_reuse``        60      pass
``random_data_stall_2``       ``data_stall``       40      pass
``random_data_stall_3``       ``data_stall``       40      pass
``random_small_2``            ``small``            60      pass
``random_small_3``            ``small``            60      pass
``random_tag_leave_small_3``  ``tag_leave_small``  50      pass
``random_tag_leave_small_4``  ``tag_leave_small``  50      pass
``random_data_stall_small_2`` ``data_stall_small`` 50      pass
``random_data_stall_small_3`` ``data_stall_small`` 50      pass
``random_odd3_2``             ``odd3``             40      pass
``random_odd3_3``             ``odd3``             40      pass
``random_odd1_2``             ``odd1``             40      pass
``random_odd1_3``             ``odd1``             40      pass
``random_one_2``              ``one``              40      pass
``random_one_3``              ``one``              40      pass
``random_wide2_2``            ``wide2``            40      pass
``random_wide2_3``            ``wide2``            40      pass
============================= ==================== ======= ======

``make latency`` gave 4,190 cycles on the same tree. The tests that
``make recovery`` runs were run one at a time on the builds of
``make regress``, and ``dv/tb/recovery.py --report-only`` read their
logs. All 41 runs passed, and the worst of the 81 measurements is 48
cycles (``wide2_desc_stream_limits``), against the target of 64.
The recovery cases added since were not in that run. In the CI run given
in the README, ``recover_unclean_window_one``, ``_8x4`` and ``_e2e``
measure 48 cycles, and the cases listed in :doc:`known_issues` (Recovery
when the next packet cannot start at once) measure 85 to 130 cycles.

Interrupts, counters, resets in windows, detector, clipping and reasons
-----------------------------------------------------------------------

The tests below check rules that no earlier top-level test or model case
reached, each on the builds that its row gives.

================================ ================== ==================================================
Test                             Builds             Rule checked
================================ ================== ==================================================
``irq_flags``                    small, 2x2, 8x4    ``irq_o`` is the level of FLAGS and IRQ_ENABLE for
                                                    every bit that a port event sets, and follows W1C
                                                    and IRQ_ENABLE writes. Every counter saturates at
                                                    0xFFFFFFFF, and COUNTER_SATURATED is set by the
                                                    first lost event (registers, Flags and interrupt
                                                    and Counters)
``reset_window``                 small, 2x2, 8x4    A soft reset keeps every register, counter and
                                                    flag, frees both banks and clears the detector, so
                                                    the next reuse packet computes its own weights, a
                                                    long-delay build that it cuts adds nothing and
                                                    counts no late build, and ``rst_ni`` inside a
                                                    window does the same (interface specification,
                                                    Flush and resets and Weight policy)
``reset_verdict``                one, 2x2           A soft reset or ``rst_ni`` that meets a reuse
                                                    packet's verdict or derate clears it, so the next
                                                    reuse-policy packet computes its own weights, and
                                                    the packets after the reset leave the same LLRs
                                                    and summaries as on a block never reset
                                                    (interface specification, Flush and resets and
                                                    Weight policy, and :doc:`arith_track`, Derate)
``reset_held``                   one, 2x2           A beat held for the waiting descriptor of its own
                                                    tag stays held through either reset and goes to
                                                    that descriptor's packet, while the beats of the
                                                    packets lost in the reset are dropped and counted
                                                    (interface specification, Packets, tags and order
                                                    and Flush and resets)
``idle_build``                   one, 2x2           STATUS.IDLE stays clear while either bank is
                                                    WRITING at the end of a long-delay build, a
                                                    recompute build, a discarded short-delay build and
                                                    a long-delay build cut by a flush or a soft reset,
                                                    and the build counters do not move after the first
                                                    read with IDLE set (registers, Control and status)
``llr_clip_4096qam``,            2x2, 8x4           Each axis value is clipped to the outermost
``llr_clip_4096qam_8x4``                            points before the max-log LLR, also for a derated
                                                    ill-conditioned tone, with corner symbols at 1.3
                                                    times the outermost point and LLR_SCALE 3 and 12,
                                                    so that the clipped LLR of most lanes stays below
                                                    saturation (interface specification, Demapping)
``reason_overlap``,              2x2, 8x4           The lowest erasure code wins where causes meet: 4
``reason_overlap_8x4``                              over 6 and 5 and 8, 6 over 7, 5 over 7, 3 over 4,
                                                    and a wrong symbol index gives reason 4 with the
                                                    expected index (interface specification, Reason
                                                    codes and Malformed input)
``short_delay_nw8_detector``,    2x2, 8x4           Short-delay windows of Nw 8 and 16 run in full and
``short_delay_nw16_detector``                       hand over at window packet Nw. Each test of the
and their ``_8x4`` cases                            detector trips alone: correlation, gain below
                                                    gain_min and above gain_max with the noise scaled
                                                    by ``|alpha|^2``, and the noise of one chain
                                                    rising and falling 6 dB. A gain step of 1.35 with
                                                    the noise scaled by ``|alpha|^2`` passes (interface
                                                    specification, Weight policy, and
                                                    :doc:`arith_track`, Verdict)
================================ ================== ==================================================

In ``reason_overlap``, the data index error inside the descriptor-error
packet may or may not count in CNT_MALFORMED type 10, because the
specification does not say whether the data of such a packet are
checked, so the case allows either count.

BANK_READ_INVALID has no event that the ports can make in a known cycle,
since every tone that could read past a watermark is erased before it
reads. ``irq_flags`` logs that bit as not checked, so its interrupt is
not covered.

With ``dv/tb/run.py --jobs 2 --build-jobs 2`` and the builds at ``-O0``,
every test in the table passed on this tree at the builds it names. The
directed tests took 3.5 s to 18.9 s of simulation and the cases 0.8 s to
5.4 s, so both directed tests are in the CI list.

Soft-bit probes
---------------

The accuracy run checks the LLRs of fresh i.i.d. channels against a
float64 MMSE. The probes below check the same bound where that run does
not reach: stale weights in reuse windows, saturated and malformed
estimates, singular channels at every SNR with ILL_DERATE at its
extremes, and flagged tones beside two equal full-scale columns, whose
other streams keep their SINR. Each probe is a model case of
``dv/tests/cases/`` at the build that ends its name, written by
``dv/model/gen_cases.py`` (``--only probe_``), and runs twice in
``dv/tb/run.py``. The case run
(``<config>/case/<case>``) compares every output with the model and
applies the invariant checks of the testbench, the LLR bound on the
tone's own SINR among them. The probe run (``<config>/probe/<case>``)
then runs ``dv/model/probe_llr.py`` on the dumps
of the case run and checks every lane of every tone with reason 0 or 1
against

  ``|L_hw| <= 10^(1/20) |L_float| + 1 LSB``

from :doc:`interface`, Accuracy and throughput targets, where L_float is
the float64 MMSE max-log LLR of the packet's own estimates, noise
variances and samples, saturated like the output and not derated. For a
reuse packet, these are the estimates of the channel that its data were
sent through, not those of the bank's source packet. The estimation-error
probes send their data through a channel that differs from every
estimate. Their cases list that channel in ``sent.hex`` (in the format of
``chest.hex``), and ``probe_llr.py`` checks their reuse packets against
it, while the compute packet keeps the bound on its own estimates. Each case names its
bound in ``meta.txt`` (``bound``), and the probe log prints it with a
line per packet: LLRs over the bound, the worst lane and the largest
ratio of the SINR used for the LLRs to the float SINR. Its closing line,
which ``run.py`` repeats beside the verdict of the probe run, gives the
LLRs over the bound of the whole case and the worst lane.

A reuse packet that passes the detector is equalized with the stored
weights and 1/alpha, and its LLRs use the SINR stored with the bank,
derated by the detector's gain and noise measure and by the bin of its
residual rho (:doc:`interface`, Weight policy, and :doc:`arith_track`,
Derate). For a pure gain or noise
step, which keeps the channel's shape, the derated SINR should then be at
most the float SINR of the packet's own channel. The reuse and stale
probes check this as a second bound on the packets with such a step
(``scale_tags`` in ``meta.txt``): every stream's SINR after the
detector's derate is at most the float SINR plus the 0.5 dB SINR target.

======================================= ========================================================= ============
Case                                    Stimulus                                                  Result
======================================= ========================================================= ============
``probe_reuse_gain_step_8x4``,          One RU of 16 tones, 16-QAM, at 25 dB with the detector    Pass
``probe_reuse_gain_step_one``,          windows at reset and Nw = 16. Tag 1 computes from H and
``probe_reuse_noise_rise_8x4``,         tag 2 reuses its bank after a gain step to 0.72 H
``probe_reuse_noise_rise_one``,         (``|alpha|^2`` of 0.52) or a noise rise of 1.88 times, in
``probe_reuse_gain_step_long_delay_*``  short delay and, for the gain step, in long delay
``probe_stale_short_delay_reset_8x4``,  Short and long delay, Nw = 4, 13 packets of 32 tones at   Pass, 0 of
``probe_stale_long_delay_reset_8x4``    25 dB with the detector windows at reset (0.9, 0.5 to     3,136 LLRs
                                        2.0, 2.0). Each reuse packet drifts from the source of    over, every
                                        the bank it reads by just under one window: a new         packet with
                                        channel mixed in to a correlation of 0.905, a gain drop   a new
                                        to ``|alpha|^2`` of 0.505, a noise rise of 1.98 times,    channel
                                        and all three at once, each with a random phase turn.     tripped
                                        The sources are packet 0, then window packet Nw in
                                        short delay and window packet 2 in long delay
``probe_stale_short_delay_tight_8x4``,  The same with the windows at 0.99, 0.9 to 1.1 and 1.1,    Pass in the
``probe_stale_long_delay_tight_8x4``    a correlation of 0.991, a gain drop to 0.911 and a noise  model, 0 of
                                        rise of 1.098 times                                       3,136 LLRs
                                                                                                  over, every
                                                                                                  packet
                                                                                                  without a
                                                                                                  pure noise
                                                                                                  rise
                                                                                                  tripped
``probe_reuse_one_stream_step_small``   Small build, 16 tones of 16-QAM, short delay, Nw = 16.    Pass,
                                        Packet 0 computes, and packet 1 is sent through H with    packet 1
                                        column 1 scaled by 0.72                                   tripped
``probe_reuse_half_band_step_small``    The same with tones 8 to 15 of packet 1 scaled by 0.72    Pass,
                                                                                                  packet 1
                                                                                                  tripped
``probe_reuse_column_step_8x4_*``       8 x 4, 16 tones of 16-QAM, noise m = 64, e = 6, short     Pass,
                                        delay, Nw = 16, windows at reset. Packet 0 computes from  packet 1
                                        H with i.i.d. entries of RMS 1/8, and packet 1 is sent    tripped in
                                        through H with column 1 scaled by 0.72. Eight seeds       every seed
                                        (``alder`` to ``spruce``)
``probe_reuse_band_step_8x4_*``,        The same with tones 8 to 15 of H scaled by 0.72, at 8 x   Pass, as
``probe_reuse_band_step_one_*``         4 and at one chain                                        above
``probe_reuse_mix_8x4_*``,              The same through ``sqrt(0.95) H + sqrt(0.05) H_new``,     Pass, as
``probe_reuse_mix_one_*``               with H_new drawn like H                                   above
``probe_reuse_clean_8x4_*``,            The same through H itself or through 0.72 H, at 8 x 4     Pass, no
``probe_reuse_clean_one_*``,            and at one chain, two seeds each (``alder``,              tone
``probe_reuse_gain_control_*``          ``birch``). Packet 1 must not be erased                   erased
``probe_reuse_estimate_error_8x4_*``,   Packets 0 to 3 at 8 x 4 and at one chain, settings as     Pass in
``probe_reuse_estimate_error_one_*``    above, all sent through one channel H. The estimates of   the model,
                                        each packet are H plus independent complex Gaussian       no tone
                                        errors of variance n/16 per entry (n = 2^-14), rounded.   erased
                                        Eight seeds (``aspen``, ``beech``, ``elder``, ``holly``,
                                        ``juniper``, ``linden``, ``poplar``, ``willow``).
                                        Packets 1 to 3 reuse the bank of packet 0 and must not
                                        be erased
``probe_reuse_unused_columns_8x4_*``    The same at 8 x 4 with an RU of one stream. Column 0 of   Pass in
                                        every packet's estimates is exactly H, and the three      the model,
                                        columns that the RU does not use carry independent        no tone
                                        values of RMS 16 LSB in each packet                       erased
``probe_sat_full_scale_8x4``            Recompute packets at 10, 25 and 40 dB with the estimates  Pass
                                        of chains 0 and 3 at or near full scale (-1.0 among
                                        them), and one packet with every chain there
``probe_sat_masked_chain_8x4``          Chain 2 masked with its estimates and samples at -1.0,    Pass
                                        chain 5 active at or near full scale
``probe_sat_noise_zero_8x4``            Every noise variance zero in the descriptor while the     Pass
                                        samples carry noise at 10, 25 and 40 dB, then zero on
                                        chains 0 and 1 only, with and without chain 0 at full
                                        scale
``probe_sat_equal_columns_8x4``         Columns 0 and 2 equal at 0, 10, 25 and 40 dB, on          Pass
                                        Rayleigh channels, on the fixed equal-columns channel
                                        and at full scale over two weaker columns
``probe_sat_rank_one_8x4``              Rank-one H at 0, 10, 25 and 40 dB, at an RMS entry of     Pass
                                        2^-4 and at full scale
``probe_singular_derate_max_8x4``,      Packets of 128 tones at 0 to 40 dB with ILL_DERATE 255,   Pass
``probe_singular_derate_one_8x4``,      1 and 0. The tones cycle through condition numbers 1,000
``probe_singular_derate_zero_8x4``      to 10^6, an exactly singular H, a weak direction spread
                                        over the streams at 10^5, a column that is a turned copy
                                        of another, the searched channel at 1,044 and two equal
                                        columns at full scale
``probe_equal_full_tone_8x4``           One recompute packet of 32 tones of 16-QAM at the reset   Pass
                                        registers, noise m = 224, e = 6. Column 2 equals column
                                        0 on every tone, the odd tones sit at full scale, and
                                        tone 25 holds a fixed channel and sample whose stream 3
                                        lies near a Q-axis boundary
``probe_equal_full_sweep_8x4``,         The same kind of channel in 16 packets of 256 tones,      Pass
``probe_equal_full_derate_max_8x4``     spread over 30 to 40 dB, with 2 to 8 bits, at
                                        ILL_DERATE 64 and 255
``probe_collinear_gain_fraction_8x4``   Packet 3 of the 3-bit case of the near-collinear model    Pass
                                        draw at 35 to 40 dB, whose stream 2 at 24.3 dB lies next
                                        to a decision boundary
``probe_copy_full_tone_8x4``            One tone whose column 2 is a turned copy of column 0 at   Pass
                                        0.99, with stream 2 at 33.4 dB and 16-QAM at the
                                        ceiling of its LLR scale
``probe_triple_full_tone_8x4``,         Flagged tones whose columns 1 and 2 each lie near         Known issue
``probe_triple_collinear_fir_8x4``,     column 0, at ILL_DERATE 0xFF
``probe_triple_collinear_palm_8x4``
``probe_sweep_*_8x4``                   Packets of a model sweep of ill-conditioned and unequal   Known issue
                                        channels that go over the bound, at LLR_SCALE above
                                        0x0100 or with estimate entries of RMS 2^-6 to 2^-9
======================================= ========================================================= ============

The results marked "Pass" were measured on the RTL with the ceiling of
every tone's LLR scale, in the CI run of this tree (``make test``).

The detector measures the residual of a reuse packet as
``rho = R / (S_a N_c n_min)`` (:doc:`arith_track`, Verdict, step 7). It
trips above rho = 1, and a packet that passes is derated by ``d_x`` of
rho's bin. Its cell test trips when the gain that fits one cell of stream
column and quarter band removes more than ``S_a N_c n_min / 32`` of the
residual (step 8). The column "Cell" below gives the largest such part of
a packet in units of that limit, so a value above 1 trips. Packets that
keep the channel's shape must pass the detector (``keep_tags`` in
``meta.txt``): the probe fails when a tone of such a packet leaves with a
reason other than 0 or 1, which the reuse controls,
``probe_reuse_gain_step_*``, ``probe_reuse_noise_rise_*`` and the
estimation-error probes check. The probe log counts the tripped tones of
every packet. The faults that the residual test mends are in
:doc:`known_issues` (Fixed, Soft bits of reuse packets).

You can print the figures below from the model with
``python3 dv/model/probe_residual.py``, which regenerates each probe
under ``build/probe_residual`` and reports rho, its bin, ``d_x``, the
largest cell part, the derate d, the trips and the LLRs over the bound for
every reuse packet, taken over the seeds of each probe. A bin of "none" is
``D <= 0``, which gives ``d_x = 256``, and "above 6" is a residual trip.
``python3 dv/model/probe_llr.py --model --case <folder>`` lists the same
LLRs packet by packet for one of the regenerated cases. The probes
themselves run in ``make test``.

===================================== ============ ============== ============== ============== ========= ============
Probe                                 Packets      rho            Bin (``d_x``)  Cell           Tripped   LLRs over
===================================== ============ ============== ============== ============== ========= ============
``probe_reuse_estimate_error_8x4_*``  1 to 3       0.465 to 0.555 5, 6 (170,     0.059 to 0.18  0 of 24   0 of 6,144
                                                                  128)
``probe_reuse_estimate_error_one_*``  1 to 3       0.051 to 0.164 2 to 4 (240,   0.028 to 0.49  0 of 24   0 of 1,536
                                                                  227, 204)
``probe_reuse_unused_columns_8x4_*``  1 to 3       0              none (256)     0              0 of 24   0 of 1,536
``probe_reuse_column_step_8x4_*``     1            13.0 to 16.1   above 6        90 to 116      8 of 8
``probe_reuse_band_step_8x4_*``       1            19.5 to 21.0   above 6        50 to 68       8 of 8
``probe_reuse_band_step_one_*``       1            2.06 to 5.29   above 6        22 to 68       8 of 8
``probe_reuse_mix_8x4_*``             1            46.8 to 58.4   above 6        7.3 to 24      8 of 8
``probe_reuse_mix_one_*``             1            5.44 to 12.5   above 6        8.7 to 58      8 of 8
``probe_reuse_one_stream_step_small`` 1            10.9           above 6        64             1 of 1
``probe_reuse_half_band_step_small``  1            9.92           above 6        45             1 of 1
``probe_reuse_clean_*``               1            0              none (256)     0              0 of 4    0 of 640
``probe_reuse_gain_control_*``,       1            1.4e-6 to      0 (252)        1.9e-6 to      0 of 8    0 of 1,280
``probe_reuse_gain_step_*``                        1.0e-5                        1.0e-5
``probe_reuse_noise_rise_*``          1            0              none (256)     0              0 of 2    0 of 320
``probe_stale_*_reset_8x4``           new channel  22.6 to 22.7   above 6        2.2 to 2.8     2 of 2
\                                     gain drop    2.98 to 6.33   above 6        0.34 to 0.76   4 of 4
\                                     noise rise   1.4e-5 to      0 (252)        1.3e-6 to      0 of 2    0 of 2,688
                                                   1.5e-5                        2.8e-6
\                                     all three    3.32 to 12.9   above 6        0.25 to 1.76   6 of 6
``probe_stale_short_delay_tight_8x4`` new channel  2.16           above 6        0.17           1 of 1
\                                     gain drop    1.67 to 1.80   above 6        0.20 to 0.21   2 of 2
\                                     noise rise   1.7e-5         0 (252)        1.9e-6         0 of 1    0 of 1,344
\                                     all three    1.72 to 1.89   above 6        0.16 to 0.29   3 of 3
``probe_stale_long_delay_tight_8x4``  new channel  2.13           above 6        0.31           1 of 1
\                                     gain drop    1.65 to 1.80   above 6        0.11 to 0.13   2 of 2
\                                     noise rise   1.8e-5         0 (252)        1.9e-6         0 of 1    0 of 1,344
\                                     all three    1.61 to 1.94   above 6        0.10 to 0.24   3 of 3
===================================== ============ ============== ============== ============== ========= ============

The rho, bin and cell columns of the stale rows leave out the packets
that computed their own weights after a trip ended their window, and the
LLR counts of the noise rise rows include them. The gain and phase steps
keep a rho of about 10^-5 from the rounding of the estimates, so their
derate falls from 132 to 129. The compute packets of the estimation-error
probes keep the bound on their own estimates. Against the channel H that
their data were sent through, those at one chain have 4 of 512 LLRs over
and those at 8 x 4 none.

Every drift of the stale probes except the noise rise lies above
rho = 1, so each such packet trips and none is demapped with stale
weights. The tight-window combined drift, at rho 1.61 to 1.94, lies
closest to the limit.

The same seeds at 8 x 4 with other estimation errors give the following
figures for packets 1 to 3. The compute packet is counted against H.

========= ============== ================= ============== =========== ============== ==============
Error     rho            Bin (``d_x``)     Cell           Tripped     LLRs over,     LLRs over,
per entry                                                             reuse packets  compute packet
========= ============== ================= ============== =========== ============== ==============
n/4       1.88 to 2.17   above 6           0.23 to 0.75   16 of 16    2 of 2,048     1 of 2,048
n/8       0.930 to 1.09  6 (128), above 6  0.12 to 0.38   7 of 19     2 of 4,352     1 of 2,048
n/16      0.465 to 0.555 5, 6 (170, 128)   0.059 to 0.18  0 of 24     0 of 6,144     0 of 2,048
n/64      0.116 to 0.139 3, 4 (227, 204)   0.015 to 0.044 0 of 24     0 of 6,144     0 of 2,048
========= ============== ================= ============== =========== ============== ==============

At n/4 and n/8 a trip ends the window, so packet 2 of eight seeds at n/4,
and five packets at n/8, compute their own weights from their noisy
estimates. The LLRs over in the reuse column lie in those packets (tag 3
of the seeds ``beech`` and ``holly`` at both errors), checked against H
like the compute packet. No packet that passes the detector has an LLR
over the bound.

The full-size build is swept by ``python3 dv/model/probe_reuse_full.py``
in the same way at 8 x 4: one RU of 16 tones with 1 to 4 streams, the
unused columns at RMS 16 LSB or at the level of the used columns, 5 to 8
active chains, 40 seeds per setting and errors of n/64 to n/4. The cases
``probe_reuse_8x4_*`` and three ``probe_stale_*_8x4_*`` cases hold the
seed with the most LLRs over the bound of one setting each, and
:doc:`known_issues` gives their figures.

The small builds are swept by ``python3 dv/model/probe_sized_reuse.py``
at 1 x 1 with 16 tones, 2 x 2 with 64 tones and 4 x 3 with 32 tones, each
with an RU of every stream count of the build and, at 4 x 3, with RUs of
3, 2, 1 and 3 streams over the band. The chain noise lies 18 to 30 dB
below the entry power of 1/64, either drawn within 3 dB for each chain or
with one chain 3 dB below the others. Every setting runs 40 named seeds
(``acorn`` to ``willow``) of 15 packets of one channel in short delay at
Nw = 4 and 16, each packet's estimates carrying errors of ``n_r / 64`` to
``n_r / 4`` per entry on chain r and fresh values in the stream columns
outside its RU. Each seed also runs with every packet computing its own
weights from the same estimates and data, and both runs are checked
against the channel that the data were sent through. The script prints,
for each setting, the reuse packets, their trips by test, the erased
packets, the bins of rho and the LLRs over the bound of the reuse packets
and of the same packets computed, followed by the seeds with an erased
packet or a lane over the bound. It also runs the column step, the band
step, the mix and the gain step of the probes above at every layout, with
exact estimates and with errors of n/16, and the stale probe with the
windows at reset and tight. The cases ``probe_reuse_sized_*`` and
``probe_stale_sized_*`` are seeds of this sweep with an erased packet or
a lane over the bound, and :doc:`known_issues` gives their figures.

Every column step on two or three streams, every band step and every mix
trips in all 40 seeds at every small build and layout. A column step on a
one-stream RU is a gain step of the whole RU and, like the gain step,
passes with no LLR over the bound when the estimates are exact.

Before the cancelled-pivot threshold of E was raised to 2^-16,
``probe_sat_equal_columns_8x4`` failed on 1 of 3,328 LLRs and
``probe_singular_derate_max_8x4`` on 26 of 14,336 (:doc:`known_issues`,
Fixed, Weak streams beside equal full-scale columns). While the cases were
written, the model was also run on one reuse packet for each test of the
detector, at both settings, with the drift moved past the window by the
same margin (the gain step with its noise scaled along, so that only the
gain test can trip). Each of these six packets tripped and each packet
just under its window passed, so the drifts sit just under the
detector's thresholds.

With ``dv/tb/run.py --jobs 2 --build-jobs 2`` and the 8x4 build at
``-O0``, the case runs took 1.4 s to 2.6 s and the probe runs 0.5 s to
1.3 s, so every probe is in the CI list. ``run.py`` takes every case
folder under ``dv/tests/cases/`` and adds the probe run of each case whose
``meta.txt`` has the key ``probe``, also in the coverage build.

Coverage
--------

Code coverage and the cover points are measured on the top-level
testbench, because every unit runs there with its real neighbours. The
testbench is built at every size that ``dv/tb/run.py`` uses, with
Verilator line coverage and with the cover properties of
``dv/checkers/lgm_cover_points.sv``, which is bound to ``lgm_top`` and
watches its ports and the internal nets between units. The same directed
tests, case folders and random seeds as ``dv/tb/run.py`` are run, and the
coverage data of the runs is merged with ``verilator_coverage``.

Running
~~~~~~~

Run the commands from the repository root.

================================================================ ==============================================
Command                                                          Purpose
================================================================ ==============================================
``make coverage``                                                Build, run every test and check the figures
                                                                 in ``build/cov/``
``python3 dv/coverage/run_coverage.py --only 2x2/malformed``     Run a subset, with the run names of
                                                                 ``run.py``
``python3 dv/coverage/run_coverage.py --report-only``            Check the data of the last run again, for
                                                                 example after editing the exclusions
``python3 dv/coverage/run_coverage.py --rtl-root <copy>``        Measure a copy of ``rtl/``
================================================================ ==============================================

The script prints one line per test run, one line per unit with its line
and branch figures, one line per cover point with its hit count, and
closes with ``N passed, N failed``. It exits with a nonzero status when a
unit is below target, a cover point has no hit, or an exclusion has no
reason or matches nothing.

The coverage builds are compiled without C++ optimization, and
``dv/coverage/lgm_coverage.vlt`` leaves the testbench and checker files
out of line coverage. The RTL points and the cover points are the same as
without it. The builds run largest first, two cores each, and the runs of
a configuration start as soon as its build is done. On 2 cores of a
shared machine, ``make coverage`` took 48 minutes of CPU time, and the
small build took 175 s of it, against more than 689 s at ``-O1`` with the
testbench lines counted. In the ``.ci/run`` of the measured figures below,
on 8 cores, the whole coverage stage took 848 s.

================================ ==================================================================
File in ``build/cov/``           Content
================================ ==================================================================
``merged.dat``                   Merged Verilator coverage data of every passing run
``merged.info``                  The same data in lcov format
``annotated/``                   Every source file with the hit count of each line
``uncovered.txt``                Every RTL line and branch arm without a hit, by file and line
================================ ==================================================================

Metrics
~~~~~~~

A unit is a folder under ``rtl/`` (``rtl/seq/`` is ``seq``). ``lgm_top.sv``
and the packages produce no coverage points, so they have no row.

Lines
   The source lines that Verilator line coverage spans. A line is covered
   when at least one coverage point that spans it was hit. Every instance
   of a module counts, so a line of a shared helper is covered when any
   instance executes it.

Branches
   Every arm of a decision: the taken and the not-taken arm of each
   ``if`` (an ``if`` without ``else`` has an implicit else arm), each
   ``case`` item including ``default``, and both arms of each ``?:``.
   These are the points that Verilator reports with the comments ``if``,
   ``elsif``, ``else``, ``case``, ``cond_then`` and ``cond_else``. Note that
   Verilator also counts the lines inside an arm as lines, so an arm with
   no hit lowers both figures.

Cover points
   Each cover property of ``lgm_cover_points`` counts the cycles in which
   its condition holds. Except where the table says otherwise, a cover
   point is disabled in ``rst_ni`` and in the soft reset.

Every unit must reach 90% of its lines and 90% of its branches, and every
cover point must be hit at least once. Only passing runs contribute,
because the testbench ends a failing run with ``$fatal`` and Verilator
then writes no coverage data. A failing test therefore lowers the figures
until it is fixed.

Invalid inversions at the top
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The floors do not keep every input away from an invalid inversion, so
``cover_inv_invalid`` is reached by legal inputs and is not excluded. The
noise floor raises a zero variance to the smallest nonzero one, but the
loading of a tone is that variance scaled by the tone's exponent and
rounded (:doc:`arith_front`, Loading), and for a zero channel it rounds to
zero. With LOAD_FLOOR at 0 the first pivot of such a tone is then zero.
With DET_FLOOR also at 0, two identical columns leave a determinant that
rounds to zero or below. The ``inv_invalid_zero_load`` cases apply both
at 2x2 and at 8x4.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists every exclusion on one line: its
kind, its target and the reason. Only code that cannot be reached by
construction, or that serves simulation only, is excluded. Code that the
tests do not reach yet stays in the figures.

============== ===================================== ===================================================
Kind           Target                                Effect
============== ===================================== ===================================================
``unit``       Folder name                           The unit is reported but not checked
``function``   ``<file>:<name>``                     Every line and arm of the function is left out
``lines``      ``<file>:<first>[-<last>]``           Every line and arm on those lines is left out
``branch``     ``<file>:<line>:<arm>``               One arm (``if``, ``else``, ``case`` ...) is left out
``cover``      Cover point name                      A cover point without a hit is not a failure
============== ===================================== ===================================================

The script prints the source text of every excluded region with its
reason, so that a line number that has moved stands out.

===================================================== ================================================================
Exclusion                                             Reason
===================================================== ================================================================
Unit ``macros``                                       Simulation models of the ASAP7 fakeram and fakeregfile macros,
                                                      which synthesis keeps as black boxes
``lgm_add_tree`` function ``level_count``             Called only from localparams, so it runs at elaboration
``lgm_recip`` functions ``bank_index_width`` and      Called only from localparams, so they run at elaboration
``seed_bank``
``lgm_csr`` functions ``cfg_index`` and               Called only from localparams, so they run at elaboration
``counter_index``
``default`` arm of the ``lgm_ingest_bg`` state case   The case lists all four values of the 2-bit state
===================================================== ================================================================

Measured figures
~~~~~~~~~~~~~~~~

The figures below come from the ``make coverage`` stage of the
``.ci/run`` that the README results table cites. All 315 top-level runs
passed, every unit met both targets, every cover point was hit, and the
check closed with 81 passed and 0 failed. The probe runs read the dumps
of their case runs and add no coverage data of their own.

======== ================== ================== ==================
Unit     Lines              Branches           Verdict
======== ================== ================== ==================
common   181 / 181 (100%)   65 / 67 (97.0%)    Pass
csr      140 / 140 (100%)   55 / 55 (100%)     Pass
demap    379 / 379 (100%)   131 / 131 (100%)   Pass
eq       297 / 298 (99.7%)  103 / 104 (99.0%)  Pass
gram     323 / 325 (99.4%)  121 / 121 (100%)   Pass
ingest   433 / 433 (100%)   201 / 202 (99.5%)  Pass
inv      287 / 287 (100%)   93 / 93 (100%)     Pass
seq      805 / 809 (99.5%)  322 / 324 (99.4%)  Pass
track    516 / 519 (99.4%)  147 / 148 (99.3%)  Pass
wbuf     177 / 177 (100%)   46 / 49 (93.9%)    Pass
wgen     317 / 321 (98.8%)  97 / 101 (96.0%)   Pass
======== ================== ================== ==================

The run left 14 lines and 14 branch arms without a hit. Every run writes
them, by file and line, to ``build/cov/uncovered.txt``, and they are not
listed here. In the earlier run that listed them, the missing arms of
``lgm_wbuf`` were commands that ``lgm_seq`` never issues in the states
that reject them (a discard of a FREE or LIVE bank, a claim or live
command on a bank whose state does not accept it) and a refused
background read-back. A unit test of ``lgm_wbuf`` would reach them.

One ``wgen`` arm (the ``if`` in ``off_index``) is not counted by Verilator,
because it holds only a return from inside a loop. The function does take
that return, since every off-diagonal entry of R would otherwise come from
entry 0 and the accuracy cases would fail. The arm is not excluded.

The cover points are grouped below by the situation they record, with the
hit counts of the same run.

==================================================== ============================================ ====================
Cover points                                         Situation                                    Hits
==================================================== ============================================ ====================
``cover_reason_<reason>`` (10)                       LLR beat with each reason code               21 to 156,855
``cover_bits_1`` to ``cover_bits_12``                LLR beat with LLRs, each bits per symbol     4,154 to 30,705
``cover_malformed_<type>`` (14)                      Each malformed-input event                   1 to 93
``cover_policy_<policy>`` (3)                        Descriptor with each policy                  871 to 1,620
``cover_reuse_nw_2`` to ``cover_reuse_nw_16``        Reuse descriptor with each Nw                206 to 1,208
``cover_detector_pass``, ``cover_detector_trip``     Detector verdict of each kind                1,313 and 298
``cover_reuse_corrected``                            Admitted tone of a reuse packet with a       58,345
                                                     correction other than one
``cover_late_build``                                 Long-delay build late for its window         41
``cover_bank_<state>`` (4)                           Either bank in each state                    400,365 to 903,593
``cover_bank_<from>_to_<to>`` (7)                    Each bank transition outside a reset         160 to 2,625
``cover_data_fifo_full``                             Data beat refused by a full FIFO             25,401
``cover_credits_exhausted``                          64 tones admitted and not yet sent           29,821
``cover_four_contexts``                              Four packet contexts in use                  306,208
``cover_desc_waits_for_slot``                        Fifth descriptor held back                   274,889
``cover_chest_dropped``, ``cover_data_dropped``      Beat with an unknown tag dropped             175 and 329
``cover_soft_reset_beat_held``                       Soft reset while an LLR beat waits for       45
                                                     TREADY (enabled in the soft reset)
``cover_hard_reset_under_traffic``                   ``rst_ni`` while the upstream presents a     27
                                                     beat (always enabled)
``cover_flush_done``                                 Flush completion                             27
``cover_inv_ill_cond``                               Ill-conditioned tone from the inversion      7,773
``cover_inv_det_floored``                            Determinant floored                          4,771
``cover_inv_invalid``                                Inversion invalid                            40
==================================================== ============================================ ====================

Mutants
-------

``dv/mutants/mutants.csv`` holds 60 one-line faults. Rows m01 to m31 were
drawn with ``shuf`` by ``dv/mutants/draw.py`` across the units, half in
control logic. Each row gives the file and line, the old and the new text,
and the unit test that must catch the fault. A row leaves the table only
when its mutant does not build or its line is gone, and later draws only add
rows.

Rows m32 to m40 and m53 to m61 were placed by hand. Each is a slip a
designer could make in logic that was changed lately or that no drawn row
reached, and each names the cheapest test that CI runs and that must catch
it.

===== ======== ========================================================================= ==============
Row   Unit     Fault                                                                     Test
===== ======== ========================================================================= ==============
m32   seq      A slot watches the bank its packet reads instead of the bank its job      ``unit_seq``
               fills, so the slot of a dual-role packet takes a new packet while that
               bank is still WRITING
m33   seq      The RU table is hidden for a packet that tripped instead of a packet      ``unit_seq``
               with a descriptor error, so the tones of the latter carry RU fields
               when a flush gives them reason 2
m34   seq      The data TREADY is not held low while ``rst_ni`` is low                   ``unit_seq``
m35   ingest   The estimate TREADY is not held low while ``rst_ni`` is low               ``unit_front``
m36   csr      A counter write in the cycle of an event loses the event                  ``unit_csr``
m37   csr      An event judges saturation on the counter's old value instead of the      ``unit_csr``
               value written in the same cycle
m38   csr      A CTRL write passes ENABLE on in its access cycle, one cycle early        ``unit_csr``
m39   seq      The data timeout closes a packet one cycle late                           ``unit_seq``
m40   seq      The descriptor snapshot keeps only the chain-mask bits of built chains,   ``unit_seq``
               so the other bits drop out of the reuse match
===== ======== ========================================================================= ==============

Rows m41 to m46 were drawn by the same script on the lines that the detector
derate, the derated SINR code of the equalizer and the hold rule for beats of
an unknown tag brought in. ``--since`` keeps the lines that ``git blame``
dates at or after the given time, and ``--files`` keeps the named files::

   python3 dv/mutants/draw.py --units seq track eq \
       --tests seq=unit_seq track=unit_track eq=unit_back --count 6 \
       --seed-name loge-mmse-mutants-derate-hold --since '2026-12-22 17:00 UTC' \
       --files rtl/track/lgm_track_derate.sv rtl/eq/lgm_eq.sv \
       rtl/eq/lgm_eq_stream.sv rtl/seq/lgm_seq.sv

The three control rows fall on the hold rule in ``lgm_seq`` and the three
datapath rows on ``lgm_track_derate`` and ``lgm_eq_stream``. The rows were
committed before any of them was run. The script skips generate blocks and
the elaboration checks labelled ``g_bad`` or ``gen_bad``, whose faults can
only fail to build.

Rows m47 to m52 were drawn in the same way on the lines that the residual
test of the detector, the LLR ceiling of ill-conditioned tones and the
WRITING term of STATUS.IDLE brought in, and were committed before any of
them was run::

   python3 dv/mutants/draw.py --units seq track demap \
       --tests seq=unit_seq track=unit_track demap=unit_back --count 6 \
       --seed-name loge-mmse-mutants-residual-ceiling-idle \
       --since '2026-12-23 03:00 UTC' \
       --files rtl/track/lgm_track_residual.sv rtl/track/lgm_track_verdict.sv \
       rtl/track/lgm_track_decide.sv rtl/track/lgm_track_sum.sv \
       rtl/demap/lgm_demap_metric.sv rtl/seq/lgm_seq.sv

The three control rows fall on the search for a WRITING bank in
``lgm_seq``, two datapath rows on ``lgm_track_residual`` and one on the
ceiling compare of ``lgm_demap_metric``.

``make mutants`` runs the rows of the units listed in
``dv/mutants/landed_units.txt``, two at a time, into ``build/mutants``. It
first runs every named test on an unchanged copy of the tree, because a
test that already fails would kill every mutant. It then applies each
mutant to its own copy, checks that the copy elaborates at the top with
slang, and runs the test through ``dv/run_tests.py --only``. The unit
runners stop at their first failing run or case there
(``LGM_STOP_AT_FAIL=1``), since one failure decides the verdict.

================= ================================================================================
Verdict           Meaning
================= ================================================================================
killed            The test built and then failed at run time, by an assertion, a mismatch
                  against the expected values or the testbench's cycle watchdog
survived          The test built and passed
no-build          The mutated copy does not elaborate at the top, so the row must leave the
                  table
test-build-error  The test's own build failed (``dv/run_tests.py`` exit code 3)
time-out          A run ran out of wall-clock time (exit code 4, or one hour for the whole test)
gone              The old text is no longer found, once and only once, in the file
================= ================================================================================

Only ``killed`` passes. A survivor passes only when it is listed in
``dv/mutants/equivalent.txt`` with the command that proves it equivalent
(``dv/mutants/prove_equivalent.py``, which runs eqy on the unit's module)
or in ``dv/mutants/waivers.txt`` with a reason. At most two waivers are
allowed. Every other verdict fails the run, and the script ends with
``N passed, N failed``.

Results
~~~~~~~

The table held 30 rows, m01 to m30, when it was first run with the verdict
rules above. The run of
``make mutants`` ran every named test on the unchanged tree (all seven
passed) and the first eight rows, and was then stopped because a failing
sequencer run lasted to the testbench's time limit. The remaining rows
were run with ``run_mutants.py --skip-baseline --only`` on the same tree,
once the unit runners stopped at their first failure.

============================== ======================================================
Verdict                        Rows
============================== ======================================================
killed (53)                    m01, m02, m04, m05, m07 to m17, m19 to m22, m24 to m29, m31 to
                               m42, m44 to m48, m51 to m61
survived, equivalent (5)       m03, m23, m43, m49, m50, proved (``dv/mutants/equivalent.txt``)
survived, waived (2)           m06, m18 (``dv/mutants/waivers.txt``)
============================== ======================================================

No row failed to build, at the top or in its test, and no run ran out of
wall-clock time. Later changes to the sequencer, the equalizer, ingest,
the Gram unit and the detector moved the lines of m17, m20, m26 and m30,
whose line numbers in the table now follow them. Every row that was
killed before (26 rows) was then run again on the final tree with
``run_mutants.py --skip-baseline --only``, and all 26 were killed. The
equivalent and waived rows were not run again. When the detector was split
into modules, m22 and m26 moved to ``lgm_track_sum.sv`` and m18 to
``lgm_track_decide.sv``. m22 and m26 were run again there and were killed.
Naming the widths and clip flags of the equalizer moved m16 and m20, and
``run_mutants.py --only m16 m20`` reports both killed on that tree.

When the shared arithmetic lost its enable ports, the line of m30 (the tied
enable of a Gram normalizer) was gone, so that row left the table. One
datapath row was drawn in its place with ``dv/mutants/draw.py --units gram
--tests gram=unit_front --count 2 --seed-name loge-mmse-mutants-gram-redraw``,
which gave m31 in the Gram unit's lane generate condition, and
``run_mutants.py --skip-baseline --only m31`` reports it killed.

Rows m32 to m40 were run with ``run_mutants.py --skip-baseline --only`` on
this tree, one at a time, after ``unit_seq``, ``unit_csr`` and ``unit_front``
had passed on it, and all nine were killed. Eight of them survived the unit
testbenches as they stood before these rows were added, so each of those
testbenches gained the check that now kills its row. The ninth, m36, is
killed by the existing counter check, in which a write of 0x100 in the cycle
of an event reads back 0x101.

===== =========================================================================================
Row   Check that kills it, and the rule it checks
===== =========================================================================================
m32   ``unit_seq`` test ``slot_build_hold``: no descriptor is accepted while the bank filled by
      the packet four descriptors earlier is WRITING (interface specification, Packets, tags and
      order)
m33   ``unit_seq`` scoreboard, in ``malformed``: every tone of a packet with a descriptor error
      carries zero RU, stream-mask and bits fields, and every other tone, erased or not, carries
      those of its RU (interface specification, LLR output)
m34   ``unit_seq`` test ``reset_tready``, with a check in every test that the data TREADY is low
      while ``rst_ni`` is low (interface specification, Flush and resets)
m35   ``unit_front``: every case presents an estimate beat while ``rst_ni`` is low, and TREADY
      must stay low (interface specification, Flush and resets)
m37   ``unit_csr``: a write of 0xFFFFFFFE to a saturated counter and of 0xFFFFFFFF to a counter at
      0, each in the cycle of an event (registers, Ordering rules)
m38   ``unit_csr``: CTRL.ENABLE read in the setup, access and next cycle of writes that set and
      clear it (registers, Control and status)
m39   ``unit_seq`` test ``data_timeout_exact``: with DATA_TIMEOUT 37, each timeout event comes 39
      cycles after the newest beat taken (registers, Thresholds)
m40   ``unit_seq`` test ``mask_high_bits``: a reuse packet whose chain mask differs only in a
      chain that is not built falls back to compute-now (interface specification, Parameters)
===== =========================================================================================

Three more placed rows were run, killed and left out of the table to keep
the CPU time that the rows add to the mutant stage under 200 s:
``NegFirstTerm`` of ``lgm_inv_kg`` cleared, so that no adjugate sign is
applied to the products g12 conj(K0i), killed by ``unit_inv`` before the
split of ``lgm_inv_kg`` into ``lgm_inv_kg_entry`` removed that parameter, the no-RU
condition of ``lgm_demap`` with ``&&`` for ``||``, killed by ``unit_back``,
and ``CancelShift`` of ``lgm_inv_pkg`` at 18 instead of 16, killed by
``unit_inv`` in case ``inv_cancel_band``, where 30 of the 60 tones then
leave without ``det_floored``. ``inv_cancelled_pivot`` passes with that
fault, because its tones cancel deeper than 2^-18.

Rows m41 to m46 were first run with ``run_mutants.py --jobs 1 --only m41
m42 m43 m44 m45 m46`` on the tree of their draw, after ``unit_seq``,
``unit_track`` and ``unit_back`` had passed on it. m45 and m46 were killed
and m41 to m44 survived. Each of the three survivors that differ from the
design in behaviour is now killed by a new check, which passes on the
unchanged tree, and m43 is proved equivalent.

===== ======== ======================================================== ==============================
Row   Unit     Fault                                                    Verdict and check
===== ======== ======================================================== ==============================
m41   seq      An estimate beat of the waiting descriptor's tag does    Killed by ``unit_seq`` test
               not close a packet with a descriptor error that waits    ``held_beat_closes_error``
               for the open job ahead of it
m42   seq      A descriptor counts as waiting whenever TVALID is high   Killed by ``unit_seq`` test
               or TREADY is low, so a beat with the tag last seen on    ``ended_tag_full``
               the descriptor bus is held while four packets are in
               flight
m43   seq      The loop over tags runs one pass too far                 Proved equivalent by eqy
m44   track    A chain outside the chain mask takes part in the         Killed by ``unit_track`` job
               derate, and a chain whose t is zero is not set to one    ``derate_masked_noise_chain1``
m45   track    Every chain whose u is not zero gives a derate of one    Killed by ``unit_track``, 37
                                                                        passing jobs give 256
m46   eq       The leading-one length of the derated SINR product is    Killed by ``unit_back``, all
               one too high                                             13 tests fail
===== ======== ======================================================== ==============================

The new checks and the rules they check:

===== =========================================================================================
Row   Check
===== =========================================================================================
m41   The first estimate beat of a descriptor that waits behind four packets closes
      descriptor-error packet 3 while packet 3 waits for the open job of packet 2, so no job of
      packet 3 is ever presented to ingest (preprocessing front end, Job start and tag rule)
m42   Estimates with the tag of the newest of four packets in flight, sent 400 cycles after its
      estimate TLAST while no descriptor is presented, are dropped while all four packets are
      still in flight (interface specification, Packets, tags and order)
m44   A noise rise of four times on chain 1, which lies outside the chain mask, leaves the
      derate of a 0.9 gain step at 207 (channel-change detector arithmetic, Derate)
===== =========================================================================================

The proof of m43 runs eqy on ``lgm_seq`` with its submodules kept as black
boxes, the same in both designs, and all 4,364 partitions were proved
equivalent in 35 minutes on one job. The extra pass at ``t = NumTags``
writes only bits past the end of ``desc_wait_hit``, ``est_wait_tags`` and
``data_wait_tags``, which are dropped.

Before the residual test, the LLR ceiling and the WRITING term of
STATUS.IDLE came in, ``make mutants MUTANT_ARGS=--jobs 2`` ran the seven
named tests on the unchanged tree and all 45 rows of that time in 1,720 s
on the shared 8-core host at a load average of about 15, with 1,808 s of
CPU time. It ended with
40 passed and 0 failed, and the five survivors were set aside as proved
equivalent or waived. The rows alone took 1,189 s of that time. Run one at
a time with a warm compiler cache, m41 to m46 took 85 s together and 86 s
of CPU time, so the new rows stay under the 200 s of CPU time that the
placed rows were held to. A row that must compile its whole testbench and
runs every test takes up to about 3 minutes at that load.

On this tree every row still finds its line, so no row left the table.
Thirteen rows follow lines that moved, and m26 carries its new line number
because its text appears twice in ``lgm_track_sum.sv``. The twelve rows on
the changed files that were killed before (m01, m02, m08, m15, m32, m33,
m41 and m42 in ``lgm_seq``, m22 and m26 in ``lgm_track_sum`` and m44 and
m45 in ``lgm_track_derate``) were run again with ``run_mutants.py --jobs 1
--skip-baseline --only`` and all twelve were killed. No earlier row lies in
``lgm_demap_metric``. The waived m18 and the equivalent m43 were run in the
same way and both survived, and ``prove_equivalent.py m43 --jobs 2`` proves
all 4,365 partitions of this ``lgm_seq`` equivalent in 354 s.

Rows m47 to m52 were run with ``run_mutants.py --jobs 1 --only m47 m48 m49
m50 m51 m52``, after ``unit_seq``, ``unit_track`` and ``unit_back`` had
passed on the unchanged tree. The three runs on the unchanged tree and the
six rows took 608 s together.

===== ======== ============================================== ==========================================
Row   Unit     Fault                                          Verdict and check
===== ======== ============================================== ==========================================
m47   seq      Every bank that is not WRITING counts as       Killed by ``unit_seq`` test
               WRITING, so STATUS.IDLE stays clear            ``recompute_b2b``, whose wait for IDLE
                                                              ends at the watchdog
m48   seq      STATUS.IDLE sets whenever the binder is quiet  Killed by ``unit_seq`` test
               and no bank is WRITING, with packets still in  ``long_trip``, in which IDLE sets while a
               flight                                         background build runs
m49   seq      The search for a WRITING bank reads one bank   Proved equivalent by eqy
               past the last
m50   track    The noise minimum loop of the residual test    Proved equivalent by eqy
               runs one pass too far
m51   track    The chain count of the residual limit reads    Killed by ``unit_track``, 7 verdicts pass
               one chain past the build                       that must trip, among them
                                                              ``one_stream_above_limit`` and
                                                              ``half_band_above_limit``
m52   demap    Every tone takes the LLR ceiling of its        Killed by ``unit_back`` test
               constellation, whatever its SINR               ``all_bits``, by the ceiling assertion of
                                                              ``lgm_demap_metric_checker``
===== ======== ============================================== ==========================================

The proof of m50 runs eqy on ``lgm_track_residual`` and proves all 278
partitions equivalent in 32 s. The extra pass writes only
``noise_min_v3[4]``, past the end of the vector, which is dropped.

The proof of m49 runs eqy on ``lgm_seq`` with its submodules kept as black
boxes and proves all 4,365 partitions equivalent in 333 s on two jobs. The
extra pass compares ``wbuf_seq_state_i[2]``, past the end of the vector,
which reads as X. The ``if`` on that X keeps ``bank_writing`` in yosys, as it
does in a four-state simulator, and Verilator wraps the read onto bank 0,
which the loop has already tested. An out-of-range read that feeds
arithmetic is not removed in this way. In m51 the read of
``chain_mask_i[8]`` at 8 chains enters the chain count, eqy takes it as a
free value and finds the count differing, and Verilator's wrap onto chain 0
counts that chain twice, so the row is killed in simulation.

Since the LLR ceiling came to every tone, the flag that m52 sets is no
longer limited to ill-conditioned tones, so its fault now holds the LLR
scale of every tone at the ceiling of its constellation. The ceiling change
moved its line from 215 to 234, and every other row still finds its own
line. ``run_mutants.py --skip-baseline --only m52`` reports it killed on
this tree, by the same assertion.

Rows m53 to m61 were placed on the logic that the cell test of the
detector, the residual bins and limit, the split of the detector sums, the
RU mask of the detector tap, the registered APB decode, the weight row
shift, the one scaling of the equalizer, the LLR ceiling table and the
snapshot stores of the sequencer brought in, one row on each, and were
committed before any of them was run. m60 lies in ``lgm_back_pkg``, which
holds the ceiling table that ``lgm_demap_metric`` reads. Each row was run
alone with ``run_mutants.py --jobs 2 --only``, the first row of each test
together with that test on the unchanged tree, which passed every time.
These ten runs, m52 among them, took 1,055 s, of which 722 s were the
``unit_seq`` run, because its run on the unchanged tree runs every test to
the end.

===== ======== ============================================== ==========================================
Row   Unit     Fault                                          Verdict and check
===== ======== ============================================== ==========================================
m53   track    The cell test measures each difference by the  Killed by ``unit_track``, 7 verdicts that
               shorter of its two parts, so the longer part   must trip pass, among them
               is cut when it is normalized                   ``empty_band_stream_step_above_limit``
                                                              and ``cell_cut_by_corr_above_limit``
m54   track    The residual trips one bin early, at rho       Killed by ``unit_track``, 13 verdicts that
               above 1/2                                      must pass trip, among them
                                                              ``residual_bin_6`` and
                                                              ``residual_edge_5_above``
m55   track    The cell sums are joined without the carry of  Killed by ``unit_track``, 14 verdicts
               their low half                                 differ, among them
                                                              ``cell_stream_step_below_limit`` and
                                                              ``cell_band_step_above_limit``
m56   ingest   The detector tap passes the streams outside    Killed by ``unit_front`` case
               the tone's RU                                  ``full/chain_masks_all``, 488 of 8,284
                                                              checks fail, the first on tap beats
m57   csr      The RU block decodes one word past its last    Killed by ``unit_csr`` after its check was
               entry, so a write to CNT_PACKETS also writes   strengthened (see below)
               RU entry 0
m58   wgen     The row shift raises the gain exponent         Killed by ``unit_wgen`` build
               instead of lowering it                         ``wgen_2x2``, 397 errors in 897 words
m59   eq       The one scaling shifts one bit too far, which  Killed by ``unit_back`` test
               halves every equalized symbol                  ``all_bits``, 649 errors, the first on
                                                              equalized tones
m60   demap    The ceiling exponent of 4 bits per symbol is   Killed by ``unit_back`` test
               one too high                                   ``all_bits``, 38 streams at the ceiling
                                                              where 42 are expected
m61   seq      The validation result of a descriptor is       Killed by ``unit_seq`` test
               stored when the descriptor is accepted, before ``recompute_b2b``, whose tones carry a
               it is known                                    wrong last-RU field
===== ======== ============================================== ==========================================

m57 survived the first run. ``unit_csr`` wrote CNT_PACKETS, whose address
follows the last RU entry, only after it had last checked the RU entries.
The test now reads every RU entry and its snapshot port again after the
counter writes and checks that no further RU write pulse came, which
passes on the unchanged tree and kills m57. The other eight rows were
killed by the tests as they stood. No row failed to build, at the top or
in its test, and no run ran out of wall-clock time.
