Known issues
============

This is the one list of failing tests, missed targets, features that are
not complete and weaknesses found by tests, proofs or reading. Failing
tests are also named in ``dv/known_issues.txt``, which the test runners
read so that a listed failure is reported as known and does not fail CI:

.. include:: ../dv/known_issues.txt
   :literal:

Missed targets and checks not met
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Recovery when the next packet cannot start at once
     - After a malformed packet the next packet's first estimate beat must
       be taken within 64 cycles of being presented. The block meets this
       only when the packet can start at once (interface specification,
       Malformed input), and it misses it in these cases:

       * Back-to-back recompute packets of 16 tones, the second with an
         estimate index error, at 1 chain
         (``recover_index_error_recompute_one``) and at 2 x 2
         (``recover_index_error_recompute_2x2``): the third packet is taken
         130 cycles after it is presented in both, because packet 0's bank
         is freed only when its data drain. The clean controls
         (``recover_index_error_recompute_control_*``) also give 130
         cycles, so the wait comes from the two banks, not from the error.
       * A flush written while a window packet's unclean build is still
         written (``recover_unclean_flush``): the flush completes when the
         running builds end, 94 cycles after the write, and the clean
         packet is taken 14 cycles after FLUSH_BUSY clears, 105 cycles after
         it is presented.
       * One recompute packet followed by three descriptor errors and a
         clean packet presented at once (``recover_desc_error_gap_one``):
         the clean packet's descriptor waits behind four packets in flight
         until packet 0's data leave, and it is taken 126 cycles after it
         is presented.
       * The case of ``recover_unclean_window_one`` with a new channel at
         window packet Nw, whose verdict trips (``recover_unclean_trip_one``):
         that packet reads its own unclean bank, so the clean packet waits
         for a FREE bank and is taken 87 cycles after it is presented.
       * A clean packet four descriptors after the packet of a discarded
         build, with two descriptor errors between
         (``recover_four_after_one``): its descriptor waits until the next
         owner's build of that bank ends, although the discarded writes
         drained earlier, and it is taken 85 cycles after it is presented,
         and 89 cycles at 2 x 2 with 4,096 tones
         (``recover_four_after_e2e``).

       After a window packet Nw whose new bank is not clean, the build that
       no packet will read is discarded and the next compute-now packet
       takes its bank. That packet is taken 48 cycles after it is presented
       at 1 chain, at 8 x 4 and at 2 x 2 with 4,096 tones
       (``recover_unclean_window_one``, ``_8x4`` and ``_e2e``).
   * - Full-design synthesis
     - No whole-design slack exists at full size. The one flat link of the
       ten unit netlists (4,935,962 cells) was stopped by a memory guard when
       OpenSTA had grown to 15.1 GB. ``make -C syn full-link`` now times
       ``lgm_top`` from a timing model of each unit instead. It has been run at
       the small build only (``make -C syn small-link``, which meets setup,
       hold, recovery and removal under the present constraints), and the
       full-size models have not been extracted. The ``lgm_wbuf`` netlist matches
       the RTL as it stands. The ``lgm_csr``, ``lgm_ingest`` and
       ``lgm_wgen`` netlists predate the registered APB decode, the
       RU-masked detector tap and the row shift of the weights, and the
       other six predate earlier changes (:doc:`timing`, Full design), so
       they must be synthesized again first. Four of them
       (``lgm_gram``, ``lgm_inv4``, ``lgm_track`` and ``lgm_eq`` at 8
       chains) are above the 300,000 cells that one synthesis may take
       beside a layout on this host.
   * - Layout
     - The constraints give every port a driver and a load, time a unit's
       ``rst_ni`` with recovery and removal, and set both minimum port
       delays to zero. Thirty-five modules have routed under them with no
       router violation and positive slack at both corners (README, Layouts,
       and :doc:`timing`, Layout). ``lgm_seq_data`` misses setup at WC by
       15.0 ps on paths from ``s_axis_data_tuser`` to a FIFO macro and to
       ``stall_o``, and hold at BC by 15.6 ps on its head output, after two
       runs. ``lgm_seq_issue`` leaves two M5 spacing violations between
       edge pins and the clock net after two runs. ``lgm_track_cells`` is
       laid out as its cut and one of its four band lanes, because whole it
       synthesized to 93,754 cells at four streams. ``lgm_wbuf`` at 1,024 tones has no routed result (three runs,
       best setup slack -178.6 ps after placement; its third run held 60,403
       instances, above the 40,000 cells of one run on this host), and its
       RTL (the write tag) has changed since its last run. The small build of
       ``lgm_seq`` held 41,566 cells after synthesis and 52,416 after
       placement, above one run on this host, so it is laid out as its
       seven parts, which hold all of its cells, and the detector sums are
       laid out as ``lgm_track_ref``, ``lgm_track_lane`` and
       ``lgm_track_total``. The wrappers ``lgm_wgen``, ``lgm_eq``,
       ``lgm_track`` and ``lgm_track_verdict`` are not laid out whole. The
       whole design at full size has no hierarchical link result, because
       the full-size netlists of ``lgm_gram``, ``lgm_inv4``, ``lgm_track``,
       ``lgm_eq``, ``lgm_wgen`` and ``lgm_demap`` must first be made on this
       tree, and the four above 300,000 cells cannot run beside a layout.
   * - CI time
     - The targets are 30 minutes on 8 cores and well inside two hours on
       2. No whole ``.ci/run`` has been made on 2 cores, so the second
       target is not measured. Each stage measured alone on 2 cores took
       about 101 CPU minutes in all (coverage 48, formal 17, model and unit
       tests 16, mutants 16, lint and elaboration 3.4), against 233 CPU
       minutes for the whole run before the coverage builds were compiled
       at ``-O0`` with the testbench lines left out of line coverage. The
       proof properties in simulation, the Verible check, mutants m32 to
       m46 and the newest tests were added after that measurement. The
       closing figure of this tree's run on 8 cores is in the README.
   * - Port clock insertion
     - ``LGM_CLOCK_INSERTION`` is one value for both corners, but the
       ``lgm_wbuf`` tree spans 537 to 792 ps at BC and 780 to 1,086 ps at
       WC, and the flow repairs hold at both. Expect hold buffers on
       port-fed flops at the late end of the WC tree and on flop-driven
       outputs at the early end of the BC tree. No store layout has reached
       hold repair with this value, so the number of these buffers is not
       known.
   * - Weight read path at 4,096 tones
     - The read data pass the 16:1 row select and the bank pick into the
       store's own read data register. Before placement the word leaves the
       selects 364 ps after the clock, 218 ps from the macro and 146 ps of
       select (``make -C syn unit-lgm_wbuf
       LGM_PARAMS_lgm_wbuf="WBUF_TONES 4096"``, with the select copies,
       before the register was added). With the register, the same target
       gives 367 ps to the register (:doc:`timing`, Worst paths and Layout).
       The wire delay across the 4,096-tone macro array is estimated from
       the 1,024-tone layout and not measured, because the store has not
       been laid out at 4,096 tones.
   * - Proof sizes
     - The requirements ask for proofs at 2 chains, 2 streams, 16 tones and
       2 RUs. The descriptor-error erasure and the credit, issue and tone
       rules of the latency proof are proved by k-induction at 16 tones.
       The bounded erasure task runs at 4 tones and the latency admission
       bound at 8, because a bounded proof must hold a whole packet within
       its depth (see Bounded proofs below and :doc:`formal`). The other
       tasks run at 16 tones.
   * - Gate-level checks
     - ``make netlist-reset`` and ``make netlist-test`` pass on the small
       netlist (887,256 cells, ``make -C syn netlist-small``), but that
       netlist predates the two-stage equalizer multiplies, the trace
       estimate of the condition, the PIVOT_LIMIT reset of 2,048 and the P0
       diagonals without the loading floor (:doc:`timing`, Gate-level
       simulation). No netlist of the RTL as it stands has been checked. The
       small netlist is above the 300,000 cells that one synthesis may take
       on this host, so it cannot be made again here.
   * - Complex multiply stages
     - The requirements give two stages for every complex multiply. The
       24x24 and 24x25 multiplies of the 24-bit inversion path in
       ``lgm_inv4`` take three, in the split form of ``lgm_cmul`` whose
       partial products are at most 13x13, which the design review chose
       for that path (:doc:`design_review`, First review, row 10). A stage
       is sized for one 16x16 multiply (about 1.5 ns at WC), and no
       two-stage form at 24 bits, with a whole 24-bit product in one stage,
       has been built or timed. The chain and weight multiplies of
       ``lgm_eq`` and those of the condition estimate take two stages
       (``EqLatency`` 19, ``CondLatency`` 55), bit-exact in ``unit_back``,
       ``unit_inv``, the back-end proofs and every top-level run. The final
       add of a two-stage multiply (33 to 37 bits) is one carry chain and
       the only add wider than 32 bits in these units.
   * - Soft bits beside three near-collinear columns
     - The float LLR bound is missed on flagged tones whose columns 1 and 2
       each lie near column 0, at ILL_DERATE 0x80 and above. Column 1 near
       column 0 makes A nearly singular, so the entries of X = C A^-1 reach 3
       to 48, and its 24-bit block holds every entry to about 2^-20 of the
       largest. Column 2 near the span of columns 0 and 1 makes E = D - XB
       cancel one diagonal entry to 2^-13 to 2^-10 of D, above the
       cancelled-pivot threshold of 2^-16, and the error of X times B leaves
       that entry 1 to 29 % wrong. The diagonal of R is then wrong by -47 to
       -11 dB, and so are the symbols of the three streams, whose float SINRs
       lie at 3 to 18 dB. Those SINRs lie below the ceiling of 64 for flagged
       tones, so only ILL_DERATE lowers their LLRs. In draws of 1,024 packets
       at 35 to 40 dB with 2 to 12 bits, 9 LLRs were over the bound at 0xFF (up
       to 8.42 LSB), 3 at 0xE0, 1 at 0x80 and none at the reset value 0x40.
       With the independent part of columns 1 and 2 between 0.01 and 0.06 of
       column 0, 32 were over at 0xFF (up to 4.62 LSB), 4 at 0xFF from 30 to 35
       dB and none at 0x40. Column 1 near column 0 together with column 3 near
       column 2, which leaves E nearly singular instead, gave 4 over at 0xFF
       (up to 1.14 LSB). The probes ``probe_triple_full_tone_8x4`` (the tone
       with the largest excess), ``probe_triple_collinear_fir_8x4`` and
       ``probe_triple_collinear_palm_8x4`` hold such tones (``python3
       dv/model/probe_sweep.py --draw triple --seed triple_high_derate_FF --snr
       35 40 --bits 2 3 4 5 6 7 8 9 10 11 12 --packets 1024 --ill-derate
       0xFF``, and the same with ``triple_tight`` in place of ``triple``).
   * - Reuse of an unchanged channel at one chain
     - A reuse packet of an unchanged channel whose estimates differ from
       the bank's by errors of n/16 per entry must be reused. At the
       one-chain build (16 tones) the cell test trips on such errors in
       about 2 % of the reuse packets, and a tripped packet is erased with
       reason 8 unless it is window packet Nw, which uses its own new bank.
       A cell there holds the four samples of one entry in its quarter
       band, so the part of the residual that the cell's own gain removes
       is about ``2 e`` for errors of e per entry, while the limit
       ``S_a N_c n_min / 32`` is only ``n / 2``. With the chain noise 18 to
       30 dB below the entry power, 40 seeds and 14 packets after the
       compute packet, the cell test tripped 16 of 544 reuse packets at
       Nw = 4 and 12 of 549 at Nw = 16 with errors of n/16 (11 and 12 of
       them erased), 103 of 463 and 92 of 477 at n/8, and none of 560 at
       n/64 (``python3 dv/model/probe_sized_reuse.py --only "one ru1"``).
       At 2 x 2 with 64 tones and at 4 x 3 with 32 tones the limit is about
       40 times that part, and no cell test tripped at n/16. The cases
       ``probe_reuse_sized_one_ru1_spread_nw4_n16_ash`` and
       ``probe_reuse_sized_one_ru1_spread_nw16_n16_almond`` fail because
       one of their reuse packets is erased.
   * - Soft bits of reuse packets behind a channel estimator
     - The LLRs of a reuse packet of an unchanged channel whose estimates
       carry errors of n/16 per entry must keep the bound against the
       float64 MMSE of the channel that its data were sent through. At the
       small builds a few lanes go over at every error from n/64 to n/4.
       The error of the bank's estimates moves the equalized symbol and
       raises the SINR of single tones, while the derate d is one figure
       for the packet that follows the mean of the error. The same
       packets computed from their own estimates, with the same errors,
       put 16 to 112 times as many lanes over at n/16, but a compute-now
       packet is held to the bound on its own estimates. An ideal float detector,
       the float64 MMSE of the bank's estimates turned by the exact gain
       and with the packet's own d, puts more lanes over than the model
       at Nw = 4 (``probe_sized_reuse.py --ideal``): 38 against 5 at one
       chain and n/16 in 40 seeds, and in 10 seeds 58 against 22 at 2 x 2
       and n/16, 9 against 6 at 4 x 3 and n/16 and 35 against 6 at 4 x 3
       with the mixed RUs and n/64. The lanes therefore come from the
       estimates and not from the arithmetic. Only a derate that covers
       the error of each tone's estimate, not only its mean, would keep
       every lane. The sweep (``python3 dv/model/probe_sized_reuse.py``)
       runs 40 seeds per setting of short delay with Nw = 4 and 16, the
       chain noise 18 to 30 dB below the entry power and within 3 dB, and
       RUs of every stream count of the build. It gives for the reuse
       packets and for their compute-now twins:

       ====== ========================= ========================= ==============
       Build  LLRs over at n/16         LLRs over at n/64         Worst (n/16)
       ====== ========================= ========================= ==============
       1 x 1  17 of 68,160 (269)        1 of 71,680 (1)           1.72 LSB
       2 x 2  255 of 1,720,320 (19,831) 54 of 1,720,320 (1,027)   4.62 LSB
       4 x 3  248 of 2,508,800 (27,836) 136 of 2,508,800 (1,910)  2.71 LSB
       ====== ========================= ========================= ==============

       The figures in parentheses are the compute-now twins. The cases
       ``probe_reuse_sized_*`` other than the two above fail on these
       lanes.
   * - Stale weights at 2 x 2 with a one-stream RU
     - With the windows at correlation 0.99, gain 0.9 to 1.1 and noise
       ratio 1.1, a drifted packet of the sized stale probe can pass the
       detector at rho 0.6 to 0.94 (bin 6) and put one LLR over the bound
       at 2 x 2 with a one-stream RU: in 3 of 40 seeds in short delay and 2
       of 40 in long delay, by at most 0.81 LSB. The derate counts the
       change as noise, although part of it lies along the channel's own
       column (Weaknesses, Shape changes at low SNR). Every other small
       build and layout, and every setting at the reset windows, keeps
       every lane. At the reset windows every drift except the noise rise
       trips, and with the tight windows a few drifts pass only with
       one-stream RUs (``python3 dv/model/probe_sized_reuse.py --only
       stale``).
       ``probe_stale_sized_2x2_ru1_short_tight_hawthorn`` and
       ``probe_stale_sized_2x2_ru1_long_tight_briar`` fail on that lane.
       Each trip erases the packet with reason 8. At the small builds, with
       the chain noise within 3 dB, the residual test begins to trip between
       n/8 and n/4 at two streams (259 of 310 reuse packets at 2 x 2 and
       n/4, none at n/8) and between n/16 and n/8 at three streams (71 of
       493 at 4 x 3 and n/8), while a one-stream RU trips only the odd
       packet at n/4 (``python3 dv/model/probe_sized_reuse.py``). At one
       chain the cell test trips first (Missed targets, Reuse of an
       unchanged channel at one chain).

   * - Soft bits of reuse packets beside a decision boundary
     - The weights of a reuse packet carry the estimation errors of the
       bank's source packet, so its equalized symbols lie off the float64
       MMSE symbols of the channel that its data were sent through. The
       derate lowers the SINR of the LLRs but does not move the symbols, so
       next to a decision boundary, where the float LLR is a few LSB, an
       LLR can pass the 1 LSB allowance of the bound. ``python3
       dv/model/probe_reuse_full.py`` measured this at 8 x 4 on reuse
       packets of an unchanged channel, 40 seeds per setting: one RU of 16
       tones with 1 to 4 streams (the columns above the RU at RMS 16 LSB
       or at the level of the used columns), 5 to 8 active chains, short
       delay with Nw of 4 and 16, noise 18 to 30 dB below entries of RMS
       1/8 and 2 to 8 bits per symbol. Every seed sends 15 packets, and
       the same packets are run again with policy 0, so that each reuse
       packet has a compute-now twin with the same estimates. With exact
       estimates no LLR of either is over the bound.

       ====== ============= ====== ==================== ======================
       Errors Reuse packets Erased Reuse LLRs over      Compute-now LLRs over
       ====== ============= ====== ==================== ======================
       n/64   31,360        0      694 of 5,728,128     7,430 of 5,728,128
       n/16   31,360        0      1,760 of 5,690,944   97,234 of 5,690,944
       n/8    30,189        1,195  2,206 of 4,909,440   201,117 of 5,677,952
       n/4    22,238        9,215  894 of 1,389,696     341,928 of 5,778,752
       ====== ============= ====== ==================== ======================

       Reuse LLRs are over the bound in 55 of the 56 settings at n/16 and
       in 44 at n/64. At n/16, 1,747 of the 1,760 are at 6 and 8 bits per
       symbol. In five settings inspected lane by lane, their float LLRs
       are at most 20 and they pass the bound by up to 3.4 LSB, while the
       compute-now twins, whose SINR has no allowance for their errors,
       pass it by up to 18 LSB. The cases
       ``probe_reuse_8x4_ru*_n16_*`` (one per RU setting) and
       ``probe_reuse_8x4_ru4_full_n64_nw16_c7_poplar`` hold the seed with
       the most LLRs over of one setting each.

       A change inside the windows whose part outside the correction is
       below the residual limit is derated in the same way, and its
       symbols carry that part. The stale probes at these sizes with exact
       estimates (a new channel mixed in, a gain drop, a noise rise and
       all three, reset and tight windows, short and long delay) passed
       1,528 of 8,017 drifted packets with 239,296 LLRs. Of these, 18
       packets with a new channel mixed in at one or two streams, alone or
       with the other drifts (rho 0.38 to 0.99), left 26 LLRs over
       (``probe_stale_long_reset_8x4_ru1_low_n0_gorse``,
       ``probe_stale_short_tight_8x4_ru2_level_n0_elder`` and
       ``probe_stale_long_tight_8x4_ru1_low_n0_spruce``).

Features not complete
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Reference model
     - The model does not model flush or soft reset, because they depend
       on cycle timing. Directed top-level tests cover them, and the random
       seeds leave them out. The data idle timeout is modelled through the
       data stalls that a case lists (the ``data_stall`` profiles), where
       CNT_MALFORMED type 13 is predicted and types 11 and 12 are a range of
       one per timed-out packet, because the specification does not say
       whether a timed-out packet also counts them. It never predicts
       CNT_FIFO_STALLS or CNT_LATE_BUILDS.
       A discarded long-delay build makes CNT_ILL_COND, CNT_INV_INVALID, CNT_SAT[2] and
       CNT_SAT[3] a range, and CNT_SAT[1] is left out there and wherever
       pulses of two tones can meet in one cycle. The model chapter gives the
       rule for each counter.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Tag reuse in the random seeds
     - The directed tests ``tag_release``, ``late_binding`` and
       ``counter_merge`` check the leave cycle of a packet, the binding of
       a late first estimate beat and a counter write that meets its event
       at their boundaries. The ``tag_leave_small`` and ``tag_leave_8x4``
       seeds reuse a tag in mixed traffic exactly in the leave cycle of its
       packet, where it must be a tag-in-use error, and in the cycle after,
       where it must be clean. In these seeds the leave cycle is always set
       by the packet's last LLR beat, because the estimates run ahead of
       the data, so the end of the estimates and the packet before set it
       only in ``tag_release``. No random seed reuses the tag of a packet
       that left no LLR beat or was flushed, whose leave cycle no port
       shows. The other random profiles still call a tag of the three
       previous descriptors in use, and the ``tag_reuse`` seeds reuse a tag
       4 cycles after its packet's last LLR beat is taken.
   * - Reuse with noisy estimates
     - The residual test cannot tell a change of the channel from
       independent errors in the two estimates, which add about
       ``2 e N_s`` to rho's numerator for each sampled tone and chain at
       an error of e per entry. With errors of n/8 per entry in both
       estimates of an unchanged channel at 8 x 4, rho is 0.93 to 1.09 and
       7 of 19 reuse packets trip, and with errors of n/4 rho is 1.88 to
       2.17 and every reuse packet trips (``python3
       dv/model/probe_residual.py``, :doc:`verification`, Soft-bit probes).
       A least-squares estimate from four training symbols without
       smoothing has errors of n/4 per entry, so reuse at four streams
       needs estimates that are smoothed to about ``n_min / 8`` or better.
       Each trip erases the packet with reason 8. At the small builds, with
       the chain noise within 3 dB, the residual test begins to trip between
       n/8 and n/4 at two streams (259 of 310 reuse packets at 2 x 2 and
       n/4, none at n/8) and between n/16 and n/8 at three streams (71 of
       493 at 4 x 3 and n/8), while a one-stream RU trips only the odd
       packet at n/4 (``python3 dv/model/probe_sized_reuse.py``). At one
       chain the cell test trips first (Missed targets, Reuse of an
       unchanged channel at one chain).
   * - Reuse with noisy estimates at fewer streams
     - rho grows with the streams of the RU, about ``2 e N_s / n`` for
       errors of e per entry, so the error at which an unchanged channel
       trips depends on the RU (``python3 dv/model/probe_reuse_full.py``,
       8 x 4, 5 to 8 chains, 40 seeds per setting, see Soft bits of reuse
       packets beside a decision boundary above). No reuse packet at n/16
       or n/64 trips.

       ======= ======================== ===============================
       Streams n/8                      n/4
       ======= ======================== ===============================
       1       0 of 8,960               12 of 8,948 (cell test)
       2       1 of 8,959 (cell test)   2,572 of 6,570 (rho 0.75 to 1.26)
       3       0 of 8,960 (rho to 0.92) every packet (rho 1.18 to 1.80)
       4       1,248 of 3,310 (rho to   every packet (rho 1.68 to 2.35)
               1.18)
       ======= ======================== ===============================

       The cell trips come at 5 and 6 chains, because the cell limit
       ``S_a N_c n_min / 32`` shrinks with the chain count and the 16
       sampled tones of these packets, while the part that the errors
       leave in a cell does not.
   * - Residual derate of both estimates' errors
     - The derate ``d_x`` counts the whole residual as interference, also
       the errors of the bank's estimates and of the packet's own, although
       the packet's data see only the bank's. An unchanged channel at 8 x 4
       with errors of n/16 per entry reaches bins 5 and 6 (``d_x`` 170 and
       128), so its reuse packets report a SINR 1.8 or 3.0 dB below that
       of a compute-now packet, in their LLRs and in the SINR summary. At
       n/64 the step is 0.5 or 1.0 dB (bins 3 and 4,
       ``python3 dv/model/probe_residual.py``).
   * - Chains with unequal noise
     - The residual limit and the cell limit take the smallest noise
       variance of the taking-part chains, while each chain's estimate
       error scales with its own noise. Errors of ``n_r / 16`` per entry on
       every chain r add about ``n_r / 2`` per sampled tone at four
       streams, so an unchanged channel trips once the mean of
       ``n_r / n_min`` over the chains exceeds about 2, for example with
       one quiet chain and the other seven 4 dB noisier. Weighting
       each chain's entries by ``sqrt(n_min / n_r)`` before the sums would
       measure every chain against its own noise and is not in the design.
       At 4 x 3 with a three-stream RU and errors of n/16, rho is 0.38 to
       0.65 with the chain noise drawn within 3 dB and 0.54 to 0.76 with
       one chain 3 dB below the other three. At n/8 the residual test
       trips 71 of 493 reuse packets in the first case and all 280 in the
       second (``python3 dv/model/probe_sized_reuse.py --only "odd3 ru3"``).
   * - Rounding of the estimates at the noise floor
     - The 16-bit rounding of both estimates leaves about
       ``(1 + |alpha|^2) / 6`` LSB^2 per entry, and neither limit makes an
       allowance for it. With every noise register zero, the smallest
       variance is the reset NOISE_FLOOR of 2^-8 LSB^2, so a pure gain or
       phase step trips on the rounding alone. An exact sign flip of the
       estimates leaves no residual but trips the cell test, because the
       floor of the cell cut leaves a difference of a few units after the
       sign change and the limit is then close to zero (detector unit test
       ``unit_track``). The packet is erased with reason 8.
   * - Changes confined to a few sampled tones or a small RU
     - The detector sees only its 64 sampled tones. A change confined to
       tones between samples leaves R at zero, so it passes. The residual
       limit is a mean over the sampled tones that carry an estimate, so a
       change that falls on one sample of 64 can carry up to 64 times the
       noise of that sample and chain before the residual test trips, and
       the cell test sees it only through the gain of its quarter band.
       A change confined to an RU that holds fewer sampled tones than a
       quarter band is diluted in its cell by the tones of other RUs, and
       a tone of a one-stream RU weighs as much as a tone of a four-stream
       RU in ``S_a``. No figure has been measured for these cases under
       the present limits.
   * - Shape changes at low SNR
     - rho and the cell parts of a change fall in proportion to the SNR.
       The new channel mixed in at 5 % of ``probe_reuse_mix_8x4_*`` trips
       at 24 dB per entry with rho of 46.8 to 58.4 and cell parts of 7.3
       to 24 (``python3 dv/model/probe_residual.py``), so the same change
       passes both tests below about 7 dB. A packet that passes is derated
       by ``d_x`` as if the change were noise, although part of it lies
       along the channel's own columns. At the small builds such a
       packet of the stale probe with the tight windows passes at rho 0.6
       to 0.94 and can put one LLR over the bound (Missed targets, Stale
       weights at 2 x 2 with a one-stream RU).
   * - Reset release at the clear pins
     - Every unit layout times its ``rst_ni`` as an input and checks
       recovery and removal at its clear pins, and the link of ``lgm_top``
       checks the release from the synchronizer to each unit's ``rst_ni``
       against the same budget. The link reads unit models extracted
       before placement, where the reset net of a unit has no buffers, so
       the model carries the budget instead of the unit's own tree, and no
       layout of the whole design exists to check the tree across
       ``lgm_top``. The small-build link has not been run with these
       checks.
   * - Flagged tones at condition number 30
     - At the reset PIVOT_LIMIT of 2,048 the trace estimate of a
       condition-30 channel with one weak direction lies near 2,700, so
       these tones are flagged (25 % of each condition-30 bin in
       ``make accuracy``). Their symbols and SINRs meet the targets, and
       only their LLRs are derated by ILL_DERATE.
   * - SINR above the float SINR at low input levels
     - Ingest rounds every whitened estimate entry to the Q15 grid before the
       tone normalization (:doc:`arith_front`, Tone normalization). When the
       entries are small and the chains have unequal noise, this rounding is a
       large part of the entries of the noisier chains, and the SINR code of a
       stream can lie above the float SINR of the packet's own estimates. With
       entries of RMS 2^-6 to 2^-9 of full scale and chains up to 6 dB apart,
       354 of 31,205 streams of unflagged tones had a SINR code more than 0.5
       dB above the float SINR, by up to 3.97 dB, and with equal noise on
       every chain none of 42,959 streams did. At the reset LLR_SCALE these
       streams put 99 LLRs over the float bound, by up to 49.96 LSB
       (``probe_sweep_olivine_*`` and ``probe_sweep_peridot_*``, from
       ``python3 dv/model/probe_sweep_cond.py --level 6 9`` under the seeds
       ``olivine`` and ``peridot``). To avoid this, keep the estimate entries
       above RMS 2^-6 of full scale. With entries of RMS 2^-3.5 to 2^-6, 3,072
       packets at the reset LLR_SCALE (seeds ``basalt`` and ``dolomite``) had
       no LLR over the bound.
   * - Rounding of the samples ahead of the weights
     - The equalizer rounds the rotated and the whitened samples to Q15
       (:doc:`arith_back`, Equalizer, steps 2 and 3). On a faded tone or at a
       low input level this rounding is a large part of the sample, and the
       symbol can lie several Q12 steps from the float MMSE symbol. This
       happens also at one chain, where only the rotation rounds. Together
       with the rounding of the estimates above, it put 336 LLRs over the
       float bound at the reset LLR_SCALE, by up to 12.29 LSB, with entries of
       RMS 2^-6 to 2^-9 (the same cases and seeds), 21 of them at one chain by
       up to 1.21 LSB. Packets at the same levels without a common phase and
       with equal noise on every chain had no LLR over the bound (768 packets,
       seed ``zircon`` with ``--plain``). Keep the input level as in the entry
       above.
   * - LLR scale above 1.0
     - The ceiling of each tone's LLR scale allows only for the half steps
       that an exact symbol carries in its Q12 value and its axis position
       (:doc:`arith_back`, LLR scale). Every other symbol error, from the
       roundings above and from the 14-bit weights and the R word, grows with
       LLR_SCALE / 256. With entries of RMS 2^-3.5 to 2^-6, LLRs over the
       float bound begin at LLR_SCALE 0x0200:

       ======== ========== ============== ====================
       Scale    Packets    LLRs over      Largest excess (LSB)
       ======== ========== ============== ====================
       0x0100   3,072      0              none
       0x0200   1,536      1              0.05
       0x0400   1,536      3              1.11
       0x1000   1,536      61             6.09
       0xFFFF   3,072      1,328          47.61
       ======== ========== ============== ====================

       The rows come from ``python3 dv/model/probe_sweep_cond.py`` with the
       seeds ``basalt`` and ``dolomite``, ``topaz`` and ``ulexite``,
       ``gneiss`` and ``hornfels``, ``jasper`` and ``kyanite``, and ``cobalt``
       and ``feldspar``, from the top row down.

       These counts leave out the weak and flagged streams of the next entry.
       Without a common phase and with equal chain noise, so that only the
       back-end roundings remain, 3,072 packets at 0xFFFF had 54 LLRs over by
       up to 4.19 LSB (seeds ``quartz`` and ``rutile`` with ``--plain``). The
       cases are ``probe_sweep_cobalt_*``, ``probe_sweep_feldspar_*``,
       ``probe_sweep_hornfels_*``, ``probe_sweep_jasper_*``,
       ``probe_sweep_kyanite_*``, ``probe_sweep_quartz_*``,
       ``probe_sweep_rutile_*`` and ``probe_sweep_ulexite_*``, and each case's
       ``meta.txt`` gives the command that drew it. Keep LLR_SCALE at 0x0100
       and scale the LLRs in the decoder if it needs a larger range.
   * - Weak and flagged streams at a large LLR scale
     - SINR_MIN (reset 2^-7, or -21.1 dB) raises the SINR code of every stream
       whose SINR is lower, and ILL_DERATE with the 18.1 dB ceiling of a
       flagged tone does not cover the symbol error of a weak stream on that
       tone. At the reset LLR_SCALE both stay inside the 1 LSB allowance. At
       0xFFFF, 516 LLRs of streams raised to SINR_MIN from a float SINR of
       -22.7 to -50.3 dB were over the float bound by up to 3.55 LSB, and 62
       LLRs of flagged tones at a float SINR of -16.7 to 0.5 dB by up to 20.48
       LSB (``probe_sweep_cobalt_*``, ``probe_sweep_feldspar_*``,
       ``probe_sweep_quartz_*`` and ``probe_sweep_rutile_*``, whose lines in
       ``dv/known_issues.txt`` name these causes). Keep LLR_SCALE at 0x0100. A
       lower SINR_MIN would raise fewer streams, but its effect on the bound
       has not been measured.
   * - Condition estimate timing
     - ``make -C syn full-lgm_inv4`` has not been run since the
       cancelled-pivot test was added and the condition estimate moved to
       the trace product and two-stage multiplies. The unit (about 1.26
       million cells) and the 4-stream ``lgm_inv_cond`` alone (420,837
       cells) are above the 300,000 cells that one synthesis may take on
       this host. At 2 streams ``lgm_inv_cond`` meets the period with 297 ps
       (``make -C syn unit-lgm_inv_cond``). Timed alone with the default
       563 ps input delay, ``lgm_inv_kg`` at 16 bits misses the period by
       165 ps from an adjugate port into a 16x16 product. It meets the
       period with 155 ps at the 188 ps delay of a register-fed input,
       which is what it sees inside ``lgm_inv_cond``. ``lgm_inv_hp`` at 16
       bits has not been timed.
   * - Width sweep
     - ``make widths`` has not been updated for the trace estimate and
       still prints the earlier largest-diagonal estimate. The estimate
       ranges of the inversion chapter come from the bit-accurate rule
       applied to sweep channels with NumPy, and the accuracy figures from
       ``make accuracy``.
   * - Equalizer product timing
     - At 2 chains and 4 streams ``lgm_eq`` meets the period before
       placement with 4 ps (249 ps with the three-stage multiplies). Its
       30 worst endpoints are single products (15x18 weight, 16x18 chain
       rotation and gain products, 4 to 51 ps), and the final adds of its
       complex multiplies keep 171 ps or more. At 1 chain and 1 stream the
       unit keeps 325 ps. These figures predate the single scaling of the
       tone exponent and the gain and the gain 1 + c. The 8-chain
       unit was not synthesized again, because its about 455,000 cells are
       above the 300,000 cells that one synthesis may take on this host, so
       no 8-chain figure exists for the two-stage multiplies (:doc:`timing`,
       Unit timing). Their placed figures come from the routed layouts of
       ``lgm_eq_chain`` (153.8 ps setup slack at WC) and of
       ``lgm_eq_stream`` at two chains with the gain 1 + c (50.6 ps, see
       Layout above).
   * - Demapper area
     - ``lgm_demap`` is 204,317 cells before placement (212,313 before its
       saturation rework), too large for one layout run, so it is laid out
       as sub-units (:doc:`timing`, Layout). The 48 exact 12x22
       LLR products dominate, and a smaller form needs a new LLR rule in the
       model, the arithmetic chapter and the expected files, checked by
       ``make accuracy``.
   * - Flop count
     - ``lgm_inv4`` held 67,396 flop bits after elaboration once its wide
       sums were split (57,400 before), of which 10,680 were delay lines
       (40,788 before the shared register-file RAMs). The lines inside
       ``lgm_inv2``, the lines in front of each scaling and the tails of D
       and A^-1 stay in flops. A later count by the same method (``yosys``
       ``proc``, ``flatten``, ``stat`` on ``lgm_inv4`` alone) gave 67,336
       flop bits, 1,241 ``$mul`` cells and 53 register-file macros at
       ``NUM_STREAMS`` 4, and 9,733, 109 and 3 at ``NUM_STREAMS`` 2. Each
       count predates the cancelled-pivot test and the trace estimate, so
       the flop count of the current unit is not known.
   * - Mutants
     - Survivors m06 and m18 are waived with reasons in
       ``dv/mutants/waivers.txt``, and m03, m23, m43, m49 and m50 are
       proved equivalent by ``dv/mutants/prove_equivalent.py``.
   * - Leftover beat with the tag of a waiting descriptor
     - A beat of an ended or flushed packet whose tag the waiting
       descriptor carries is held and then taken into the new packet,
       because the block cannot tell it from that packet's own beat. The
       interface specification (Packets, tags and order) therefore asks
       you to reuse a tag only once the upstream has stopped sending the
       earlier packet.
   * - Progress past a held beat
     - The drop proofs show that a beat of an unknown tag is taken within 4
       cycles unless a descriptor of its tag waits or is in validation.
       That a beat held for such a descriptor still lets the packets in
       flight leave is not proved, because ``progress_gap`` assumes that no
       beat of an unknown tag is presented while the data hold register
       keeps a beat (:doc:`formal`, What the proofs leave out). The
       top-level cases ``hold_*`` and the test ``flush_leftover`` check it
       in simulation at 1 x 1 and 8 x 4.
   * - Estimate beats of a waiting packet
     - Ingest holds the first estimate beat of an accepted packet until
       the sequencer presents its job, so the estimate stream waits while
       that packet waits for a free bank. This is intended, and the data
       of earlier packets still drains.
   * - Bounded proofs
     - ``recover_bound``, ``latency_admit`` and ``progress_gap`` are bounded
       at 80, 40 and 48 cycles, and the bounded erasure task at 28 cycles
       (:doc:`formal`). ``latency_admit`` runs at 8 tones per packet so that
       its cover reaches a whole packet inside that depth. At 16 tones it
       needs an admission bound of 24 cycles and 48 cycles for a whole
       packet, and a run outside ``make formal`` found no counterexample in
       cycles 1 to 49 (421 s). ``progress_gap``, a tone leaving at least
       every 28 cycles through trips and the long-delay hand-over, checks a
       whole gap only when it starts by cycle 20, and its hand-over cover
       needs 34 of the 48 cycles. An ``abc pdr`` run of it stopped undecided
       in frame 31 after 15 minutes, and k-induction at k = 30 with the bank
       ownership lemmas failed in its step. ``erase_desc_error``,
       ``latency_credit``, ``latency_issue`` and ``latency_tone`` are proved
       by k-induction at 16 tones. Admission of packets longer than 8 tones
       is left to the simulations.
   * - Detector verdict in a soft reset
     - ``lgm_track`` registers the soft reset with its tap, so it clears one
       cycle late, and a verdict can leave in the second cycle of a soft
       reset. The sequencer ignores it because it is in soft reset too. The
       unit refuses a ``SoftResetCycles`` below 2 at elaboration.
   * - Detector flops
     - Registering the tap at the port holds the sampled entries one stage
       longer, which adds 32 flops per active entry (1,024 at 8 x 4) to
       ``lgm_track``. The tap of ``lgm_ingest`` waits one cycle for the RU
       lookup, which adds as many again to ``lgm_ingest``.

Fixed
-----

These faults were listed here before and are now fixed, each with the test
that fails without the fix. Where no test fails without it, the item says
so and names the tests that pass with it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Fix and test
   * - Soft bits of reuse packets
     - A reuse packet that passed the detector was equalized with the
       stored weights and one correction 1/alpha, and its SINR was derated
       by one gain and noise figure for the whole packet. A change of the
       channel's shape inside CORR_THRESH, a gain step on one stream or a
       gain step on part of the band was demapped above its own SINR. The
       detector now also trips when the residual
       ``R = E_new - |C|^2 / E_ref`` exceeds ``S_a N_c n_min``, or when the
       gain that fits one stream column over one quarter band removes more
       than ``S_a N_c n_min / 32`` of it, and it derates a packet that
       passes by the bin of its residual (:doc:`arith_track`, Verdict and
       Derate). At the probes' 24 dB such a packet trips and is erased
       with reason 8.

       The probes send packet 1 of a pair through H with column 1 scaled by
       0.72 (``probe_reuse_column_step_8x4_*``), through H with tones 8 to
       15 scaled by 0.72 (``probe_reuse_band_step_8x4_*`` and ``_one_*``)
       and through ``sqrt(0.95) H + sqrt(0.05) H_new``
       (``probe_reuse_mix_8x4_*`` and ``_one_*``), each under eight named
       seeds, and so do the four stale probes and
       ``probe_reuse_one_stream_step_small`` and
       ``probe_reuse_half_band_step_small``. In every one of them the
       changed packet trips, and no LLR is over the bound. The clean-reuse and gain-step
       controls (``probe_reuse_clean_*``, ``probe_reuse_gain_control_*``)
       and ``probe_reuse_gain_step_*`` and ``probe_reuse_noise_rise_*``
       fail when a tone of their reuse packet is erased, and none is.
   * - Unused stream columns in the residual
     - The detector sums ran over every stream column of the build, also
       those that the packet's RU does not use, so estimates with
       independent values in unused columns (RMS 8 LSB at 8 x 4 with a
       one-stream RU) tripped an unchanged channel at 1.05 times the limit
       of that time. The tap now zeroes every stream column at or above the
       tone's RU stream count, and ``S_a`` counts only the samples that
       carry an estimate (:doc:`arith_front`, Masking). The probes
       ``probe_reuse_unused_columns_8x4_*`` (RMS 16 LSB in the three unused
       columns) give rho = 0 and no trip. Whether they fail without the
       mask under the present limits has not been checked. Detector unit
       test ``unit_track`` checks the
       columns above the build's stream count and a zero band in ``S_a``.
   * - Unflagged tones beside a near-collinear pair
     - When column 2 is a turned copy of column 0 at 0.7 of its size and
       clipping breaks the copy, the tones that stay unflagged had the
       pair's weights set the tone's one weight exponent, so streams 1 and
       3 kept about 9 bits, and 28 of 315,392 LLRs in 512 packets at 35 to
       40 dB were over the bound in the model, up to 14.43 LSB. Every
       stream now keeps 14 bits under its own row shift
       (:doc:`arith_wgen`, Weights), and every tone limits its LLR scale by
       a ceiling from its bits per symbol (:doc:`arith_back`, LLR scale).
       The same draw leaves no LLR over the bound, and neither does the
       draw of 752 packets at 20 to 40 dB at any of ILL_DERATE 0x40, 0xE1,
       0xF0 and 0xFF (``python3 dv/model/probe_collinear.py``,
       :doc:`accuracy`). Draws of 1,024 packets with 2 to 12 bits at 20 to
       30, 30 to 35 and 35 to 40 dB, at ILL_DERATE 0x40, 0x80, 0xE0 and
       0xFF, give none over the bound for the turned copy and for two equal
       columns (``--draw turned`` and ``--draw equal``). The
       top-level probes ``probe_collinear_*`` have no LLR over the bound in
       the model, and five of the seven have 1 or 2 over under one shift
       per tone.
   * - Weak streams beside equal full-scale columns
     - On a tone whose columns 0 and 2 are equal and at full scale while
       columns 1 and 3 sit about 30 dB lower, E = D - XB cancels to 2^-17
       and 2^-18 of D. The strong-pair entries of R then set its exponent,
       and R_10, R_12, R_30 and R_32 keep only 3 to 6 bits, so the symbols
       of streams 1 and 3 were up to 15 dB worse than the float MSE while
       their SINR matched the float SINR (23 to 31 dB) within 0.1 dB. One of
       the 3,328 LLRs of ``probe_sat_equal_columns_8x4`` and 26 of the
       14,336 of ``probe_singular_derate_max_8x4`` were above the float
       bound. The cancelled-pivot threshold of E is now 2^-16 of D
       (:doc:`arith_inv`, Inversion path), so these tones are floored and
       take the lower SINR clamp. Three tones of the first probe and six of
       the second are floored, with E between 2^-17.1 and 2^-18.0 of D. The
       same channels floor two tones of ``probe_singular_derate_one_8x4``
       and five of ``probe_singular_derate_zero_8x4``, and every other
       committed case is unchanged, the 25 accuracy cases included, whose
       deepest cancellation is 2^-13.6. Both probes failed before the change
       and pass with it. Inversion unit case ``inv_cancel_band`` holds tones
       at 2^-17 and 2^-15 of D. At the old threshold 30 of its 60 tones
       leave without ``det_floored``, and with the new one it passes.

       The floor costs soft bits. Every stream of a floored tone gives
       zero LLRs, so the weak streams lose soft bits worth 23 to 31 dB of
       SINR. The fix that keeps them widens E^-1, Z, F and the R word to 28
       bits. In the model it passes both probes at the old threshold with
       the error of streams 1 and 3 at least 5.5 dB below the float MSE,
       while 26 bits leave 18 LLRs over the bound and a 24-bit R word 25.
       It costs 64 more wires on the R port, 28x24 instead of 24x24
       multiplies in the scale and ``hp`` steps of Z and F, and 28x16
       instead of 24x16 in the 512 lane products of ``lgm_wgen``, whose
       merged sum then passes the 32-bit add limit of the lane. It is not
       in the specification or the RTL, and
       ``python3 dv/model/probe_trials.py --cancel-bits 18 --width 28``
       reruns the probes under it.
   * - Reset release to the ready outputs
     - At the small build before placement, the paths from the reset
       synchronizer to ``s_axis_chest_tready``, ``s_axis_data_tready``,
       ``pready`` and ``pslverr`` failed by 15,602 to 15,700 ps at WC,
       because the ready gates took the reset net of every flop. They now
       take a copy of the last synchronizer stage through the new
       ``rst_ready_ni`` input of ``lgm_csr``, ``lgm_seq`` and
       ``lgm_ingest``, and meet the period with 1,056.9 to 1,151.2 ps
       (``make -C syn small-link``, :doc:`timing`, Small build). No port
       changes in any cycle. The register, sequencer and front-end unit
       tests, the reset tests of the top-level testbench (``hard_reset``,
       ``soft_reset``, ``reset_edges`` and ``reset_cuts``), the 14 proof
       tasks of the sequencer harness and their simulation counterparts
       pass with it, and mutants m04, m34 and m35 are still killed. No test
       fails without it, because the fault was one of timing only.
   * - File length
     - ``lgm_gram``, ``lgm_seq_bind``, ``lgm_inv4`` and ``lgm_inv_cond``
       held 631 to 791 lines of logic. They are split at their stage
       boundaries into ``lgm_gram_diag``, ``lgm_gram_block``,
       ``lgm_seq_bank``, ``lgm_inv_block``, ``lgm_inv_cond_block`` (since
       folded into ``lgm_inv_block``) and ``lgm_inv_cond_tail``, and every
       RTL file now holds fewer than 600 lines of logic.
       A Yosys equivalence check of each old unit against the new one
       passed at the sizes it was run (``lgm_gram`` at 1x1, 2x2, 4x3 and
       8x4, ``lgm_inv4`` at 2 and 4 streams), and the unit, top-level and
       proof runs give the same outputs.
   * - Block path written twice
     - The 24-bit block path of the inversion and the 16-bit block path of
       the condition estimate were two modules with the same stages. They
       are now one module, ``lgm_inv_block``, with the mantissa width and
       the width of the carried data as parameters. ``INVERSION`` adds the
       determinant floor, the cancelled-pivot test and the Z block, and the
       condition estimate keeps its narrower RAM words. A Yosys equivalence
       check of ``lgm_inv4`` before and after the change passed at 2 and 4
       streams, with the arithmetic modules and the RAM arrays kept as
       black boxes on both sides. The unit tests still match the model in
       every slot, and ten top-level runs at 2x2 and 8x4 pass. No test
       fails without this change, because the behaviour is unchanged.
   * - Condition flag on evenly spread channels
     - An 8x4 channel whose weak direction was spread evenly over the four
       streams was not flagged from condition number 110 to 10,450, because
       the largest-diagonal estimate lies up to 16 times below cond(P0).
       The estimate is now the product of the traces of P0 and of its
       inverse, which bounds cond(P0) from above, and the PIVOT_LIMIT reset
       is 2,048 (design review, row 3.1). Model test
       ``model_cond_equal_basis``, inversion unit case
       ``inv_cond_equal_basis``, top-level cases ``cond_equal_basis`` and
       ``cond_equal_basis_8x4``, and ``make accuracy``.
   * - Counter of a descriptor taken at a soft reset
     - A descriptor taken in the cycle of a CTRL.SOFT_RESET write, or one
       cycle before, was accepted at the port but never counted in
       CNT_PACKETS, because the count came at validation, three cycles
       after the handshake. It now comes at the handshake, and the
       registers chapter gives the cycle in which each counter shows its
       event. Directed test ``port_timing`` (2x2 and small).
   * - Wait for a long-delay build that is not used
     - The first packet of the next window waited for a long-delay build
       that it could not use, after an RU table write or a mismatch, and
       counted a late build. It now falls back to compute-now at once and
       the build is discarded. Directed test ``stale_build`` (2x2).
   * - Cancelled pivots of E
     - With LOAD_FLOOR below its reset value, a channel whose columns 0 and
       2 are equal left the Schur complement E with a pivot at the rounding
       level while det(E) stayed above DET_FLOOR, so streams 0 and 2
       reported a SINR 3.5 dB to 36 dB above the 0 dB that the channel
       allows (design review, Changes after the review, row 3.2).
       ``lgm_inv4`` now floors a tone whose E has cancelled a diagonal entry
       of D, as the inversion chapter gives, so the tone takes the lower
       SINR clamp. Inversion unit test ``inv_cancelled_pivot`` (150 tones at
       LOAD_FLOOR 2^-21, 2^-24 and 0) failed on 121 tones before and passes
       with it, and model test ``model_singular_low_load`` passes.
   * - APB transfer in reset
     - An APB write completed in its first access cycle while the block
       was in reset, against the rule that no port accepts a transfer while
       the logic behind it is in reset. PREADY and PSLVERR are now held low
       from ``rst_ni`` falling until the synchronizer releases the block,
       and an access still presented then completes as in the interface
       specification (Reset). ``reset_cuts`` (2x2, small and 8x4) and the
       register unit test hold accesses through a reset and fail on the
       earlier ``lgm_csr``.
   * - Elaboration errors in simulation builds
     - Verilator turns an elaboration-time ``$error`` into the warning
       USERERROR, and every simulation build passed ``-Wno-fatal``, so the
       53 parameter checks of the RTL stopped only ``make lint`` and
       ``make elab``. Every Verilator build now adds ``-Werror-USERERROR``
       and ``-Werror-USERFATAL``. No check fires on any shipped, unit or
       proof-property build, and a check planted in a copy stops the build.
   * - Release of a packet closed by a later tag
     - The second of two descriptor-error packets whose estimates one later
       tag closes stayed in flight up to three cycles after the rule of the
       interface specification, because it waited for an estimate job of
       its own. ``lgm_seq`` now sees the waiting estimate beat and closes
       such a packet without a job. A long-delay background build holds no
       descriptor, because it keeps its own copy of its source packet's
       settings, and the specification now says so. ``tag_release`` failed
       on both points at 2x2, 8x4 and the small build.
   * - RU fields of flushed erasures
     - A tone of a packet with a descriptor error that a flush turned into
       reason 2 carried the RU, stream-mask and bits fields of its RU table
       instead of zero. ``lgm_seq`` now shows an empty RU table for such a
       packet. ``flush_desc_error`` failed before the change on the 1x1,
       8x2 and small builds and passes with it.
   * - TREADY in the first reset cycle
     - The estimate TREADY, and at times the data TREADY, was high in the
       first cycle of ``rst_ni`` low, because the idle state of the input
       stages takes a presented beat to drop it. Both are now held low
       while ``rst_ni`` is low. ``hard_reset`` failed before the change on
       the 1x1 build, the small build and some 8x2 seeds, and passes with it.
   * - Slot reuse during a weight build
     - A packet could leave while the weights built from its estimates were
       still in ``lgm_gram``, ``lgm_inv4`` and ``lgm_wgen``, and the next
       descriptor then took its context, so the rest of its tones used the
       new packet's thresholds. ``lgm_seq`` now keeps a context from new
       descriptors until the bank of its build leaves WRITING, so the
       clamps that ``lgm_wgen`` reads a cycle before the write are always
       the tone's own packet's. The cases ``slot_reuse_during_build`` and
       ``slot_reuse_during_build_8x4`` failed before the change (192 of 200
       LLR beats and 3 SINR beats) and pass with it.
   * - Data TLAST missing without data
     - The model now counts a data TLAST missing (type 12) for a packet
       that a later tag closes before any data beat, as the block does
       (``slot_reuse_during_build``).
   * - Situations no test reached
     - Clearing ``CTRL.ENABLE`` with packets in flight, a write to
       ``DATA_TIMEOUT`` while a packet is open, a reuse packet that falls
       back to compute-now on a mismatch, and ``rst_ni`` during a soft
       reset, a flush or an APB access are now reached and checked by the
       directed tests ``enable_in_flight``, ``timeout_write``,
       ``reuse_fallback`` and ``reset_cuts`` at 2x2, 8x4 and the small build.
   * - Malformed test at 16 tones
     - The directed ``malformed`` test sent packets of 24 tones, so it was
       not run on builds with MAX_TONES below 24. Its packets are now capped
       at MAX_TONES, and it runs on the 1x1 build in CI.
   * - Adjugate negation in the block inversion
     - ``lgm_inv4`` missed the period at full size by 49 ps on the negation
       of the adjugate's off-diagonal entries in front of a gain multiplier.
       ``lgm_inv_kg`` now takes the Hermitian block and negates the two
       products with the off-diagonal entry in its sum stage, bit for bit
       as before, and the unit meets the period with 211 ps
       (``make -C syn full-lgm_inv4``, in a run made before the
       cancelled-pivot test and the trace estimate). The inversion unit
       testbench, the 8x4 and small top-level runs and mutants m21 and m28
       pass.
   * - Gate-level case build
     - ``make netlist-test`` had no result, because Verilator did not build
       the small netlist with the cell models in useful time. The cells are
       now replaced by their Liberty functions and each unit is compiled
       into a library of its own, and the case passes on the netlist
       (:doc:`timing`, Gate-level simulation).
   * - Proof depth and its covers
     - Every bounded proof now has a cover that reaches its whole scenario
       within its depth. The erasure task and its covers run at 4 tones per
       packet, where ``cover_packet`` reaches a whole clean packet in cycle
       24 and the new ``cover_malformed_next`` a clean packet followed by a
       whole malformed one in cycle 28. The latency task runs at 8 tones,
       where its stand-in's 8-slot jobs hold every packet whole, and its
       cover reaches one in cycle 32 of 40. The recovery covers reach a
       malformed packet and a clean one after it in cycles 19 and 23 of 80
       (:doc:`formal`, Results).
   * - Equalizer file length
     - ``lgm_eq.sv`` held about 690 lines of logic. The rotation and
       whitening of each chain are now in ``lgm_eq_chain`` and the weight
       products, sums and rounding of each stream in ``lgm_eq_stream``,
       both kept by module at 8 chains. The split is bit-exact, and every
       test and proof passes unchanged.
   * - Meaning of CNT_FIFO_STALLS
     - The register table counted every cycle with data TVALID high and
       TREADY low, while the block counts only the cycles of a full data
       FIFO. The table now gives the block's rule, which the architecture
       names, and ``reg_collisions`` checks both sides of it at 2x2, 8x4
       and the small build.
   * - Estimate packet closed by a held beat
     - The interface specification now says that a beat with a later
       packet's tag closes the open estimate packet in the first cycle in
       which it is presented, taken or not, as the block does. The reason
       check of the top-level invariants marks the packet's estimates
       malformed from that cycle. ``random_odd3_11``, ``random_odd3_12``,
       ``random_odd3_12_packets_7_to_9``, ``random_small_2``,
       ``random_small_10`` and ``random_small_13`` failed on that check
       before and pass with it.
   * - Weight reads of erased tones
     - ``lgm_seq`` sends a tone of reason 3, 4 or 5 with zero samples and
       rotation, and ``lgm_eq`` issues no weight read for it, so the tone
       takes the all-zero word, never saturates and never counts in
       CNT_BANK_READ_INVALID (interface specification, Weight reads).
       Sequencer test ``erased_reads``, and ``lgm_eq_checker``, which in
       every top-level run requires a read for every other tone and none
       for these.
   * - Beats of an ended packet's tag
     - The tag rules of the interface specification now cover a beat with
       the tag of a packet whose stream has ended. It is handled as a beat
       of an unknown tag, so it is dropped and counted in CNT_CHEST_DROPPED
       or CNT_DATA_DROPPED. Top-level cases ``chest_ended_tag_beat`` and
       ``data_ended_tag_beat`` at 2x2 and 8x4.
   * - Detector job completion
     - The detector chapter keeps one rule: a job whose every sampled tone
       was taken is complete, even when a dummy last beat closes it before
       its tone count. The model follows it and no longer trips a reuse
       packet closed by the next tag after its last sample. Top-level cases
       ``short_delay_closed_after_samples`` (2x2) and
       ``long_delay_closed_after_samples_8x4``, which expected a trip
       before.
   * - Counters the specification left open
     - The inversion chapter gives one CNT_SAT[2] pulse per tone with any
       saturation cause, and the interface specification the weight reads of
       tones erased before equalization. The model now predicts CNT_SAT[2],
       CNT_SAT[5] and CNT_BANK_READ_INVALID in every case and random seed, as
       a range where a discarded build's timing decides. Cases
       ``chest_tlast_early``, ``chest_closed_short``,
       ``chest_closed_at_once``, ``chest_tlast_early_held`` (2x2 and 8x4),
       the ``desc_*`` cases, ``small_recompute`` and
       ``ru_streams_mixed_snr40``.
   * - Adds wider than 32 bits
     - The rotation factor of ``lgm_eq`` adds its two 16x16 products and
       the rounding bit in one 33-bit sum, the final add of a two-stage
       complex multiply, which is one carry chain and not an adder tree
       (see Complex multiply stages above). It replaced an earlier fix that
       summed the parts above and below the rounding bit separately.
       Bit-exact in ``unit_back``, whose ``rotation`` and ``rotation_2x2``
       cases drive rounding ties and the saturating pair.
   * - Slot enable of the block differences
     - The four block differences (``lgm_inv_sub``) run on every cycle like
       the other stages of ``lgm_inv4``, so the slot enable drives only the
       delay RAMs. ``lgm_inv_sub_checker`` no longer counts enabled cycles
       from startup: bound to ``lgm_inv4``, it checks the operands of each
       difference only when the slot valid of ``lgm_inv4`` is set at the
       stage where they are ready. ``unit_inv`` now binds the checker and
       starts every flop and RAM entry at a random value, as the top-level
       runs do; checked on every cycle there, the operands fail the check
       in the first cycle, and qualified by the slot valid they pass.
   * - RU table write in the cycle a job is taken
     - The sequencer hides a reuse job from ingest, and takes it back, in
       the cycle in which a write to its bank's table arrives and from then
       on, so ingest can no longer take it one cycle after the write
       completes. The proof property found a second case, a write in the
       cycle in which window packet Nw claims its free bank, whose
       dual-role job was presented on a stale bank in the next cycle. The
       interface specification (Weight policy) gives the bind cycle.
       Sequencer tests ``ru_write_before_take``,
       ``ru_write_just_before_take``, ``ru_write_at_take`` and
       ``ru_write_in_claim``, and proof ``bank_ru_fresh`` (task
       ``bank_ru``, k-induction at k = 4).
   * - Sequencer unit test sizes
     - CI runs every sequencer test at the small build of the proofs (16
       tones, 2 chains, 2 streams, 2 RUs) on seed 1, beside the unit sizes
       on seeds 1 and 2. Test ``unit_seq``.
   * - Macro control fan-out at 4,096 tones
     - Each macro row of a bank (16 rows of 4 macros at 4,096 tones) has its
       own enable, write-enable and address registers, with the row decode
       ahead of the enable, and the read latency is unchanged. The store
       gave the same outputs as the earlier store in every cycle of 100,000
       random cycles at 4,096, 1,024 and 300 tones. The sequencer tests at
       full size and the directed 8x4 top-level runs pass. With the copies
       the full store meets the period before placement with 861 ps, on a
       path from the read address port to a row address register, against
       632 ps on the write enable fan-out before (:doc:`timing`, Full
       design). It has not been laid out.
   * - Wide adds in the detector verdict and the equalizer
     - ``lgm_track_verdict`` pairs the squared correlation on 29 bits and
       merges it on 27 bits in a stage of its own, and negates the
       correction's imaginary part on 19 bits before the product, so the
       correction is ready 15 cycles into the verdict. The verdict takes 21
       cycles (``TrackVerdictLatency``) because the derate runs the chains
       through one reciprocal, and the detector 33 (``TrackLatency``) with
       the registers of its tap at the port. The multiplies of ``lgm_eq`` have since
       returned to two stages (see Complex multiply stages above).
       Bit-exact in ``unit_back``, ``unit_track`` and every top-level run.
   * - Wide adds in the reciprocal and the 2x2 inversion
     - ``lgm_recip`` forms only the low 27 bits of its seed product, and its
       last stage is one 25-bit add whose bit 24 is the clamp. ``lgm_inv2``
       subtracts its 50-bit determinant in 25- and 26-bit halves and
       compares it with the floor in three parallel parts. The latency is
       unchanged. Every input at 16, 18 and 24 bits was checked bit for bit
       against the old reciprocal, and ``unit_inv`` and the top-level tests
       pass.
   * - Wide adds in the block inversion
     - ``lgm_inv_kg``, ``lgm_inv_hp`` and ``lgm_inv_sub`` add their 48-bit
       sums in 24-bit halves over two stages. The difference is kept in 2W
       bits, and ``lgm_inv_sub_checker`` checks its operand range. The
       complex multiplies of the condition estimate take two stages
       (``CondLatency`` 55) and those of the 24-bit path three, so
       ``InvLatency`` is 62 cycles. Bit-exact in ``unit_inv`` and at the top
       level.
   * - Flush in the proofs
     - The proof harness connects ``seq_ingest_flush_o`` to the ingest
       stand-in, which stops sending tone slots and closes a flushed job as
       ``lgm_ingest`` does. The erasure cover ``cover_flush_close``
       reaches a flush that closes a taken estimate job and completes, and
       every proof task passed again with the flush connected.
   * - Flush of a packet whose upstream stops
     - A flush now closes every open packet by itself (interface
       specification, Flush). Sequencer tests ``flush_est_stop``,
       ``flush_est_stop_long`` and ``flush_no_data``; top-level ``flush`` at
       2x2 and 8x4.
   * - RU table generation wrap
     - A write to an RU table makes every bank built under it stale for
       good, and a reuse job presented but not yet taken is taken back when
       its bank turns stale. Sequencer tests ``ru_write_256`` and
       ``ru_write_in_window``; top-level cases ``ru_write_same_value`` and
       ``ru_write_in_window`` (2x2 and 8x4).
   * - Weight rule exception
     - A weight part that would round to exactly -1/2 is set to the next
       code down, so every weight set meets the bit rule (weight generator
       chapter). Weight generator test case ``below_half``.
   * - Trip after a short-delay handover
     - A tripped packet now waits until its bank is readable before its
       erasures are admitted, so its tones leave with reason 8. Sequencer
       test ``short_handover_trip``; top-level case
       ``short_delay_trip_after_handover_6_tones``.
   * - Timing breaches in the datapath
     - The three-stage ``lgm_cmul`` splits both operands, the adder trees of
       ``lgm_wgen`` add at most 32 bits per stage and its weight scale search
       takes two stages, and ``lgm_track`` gives its 18x18 multiplies two
       stages. Each is bit-exact in its unit test and at the top level.
   * - Mutant build errors
     - A mutant is killed only when its test builds and then fails, and a
       test that does not build or times out fails the mutant run.
   * - Unit references
     - The detector, inversion and weight generator tests compare every
       output word with the model's own arithmetic.
   * - Random seed with an undetermined table write
     - ``random_framing_errors_1`` wrote an RU table while a packet using it
       could be accepted but not yet bound, so its outcome depended on
       timing. The random generator now makes every table write once the
       packet before it is bound, and holds the next descriptor until the
       write completes. The seed passes with the RTL unchanged.
   * - Bank exclusivity proof depth
     - ``bank_one_access`` and ``bank_build_alone`` on the sequencer with
       the weight store are proved by k-induction instead of being bounded
       at 40 cycles.
   * - Wide adds in the front and back ends
     - ``lgm_gram`` and the ingest setup add and compare at most 32 bits per
       stage, and so do the stream path of ``lgm_wgen``, the roundings of
       ``lgm_eq`` and ``lgm_demap`` and the lane sums of ``lgm_track``. Each
       is bit-exact in its unit test and at the top level.
   * - Stream-count mask in the Gram unit
     - A stream-count mask register in each chain lane of ``lgm_gram``
       drove about 160 multiplier inputs, and synthesis by module buffered
       it in series (-470 ps at 8 chains). The streams outside the RU are
       now zeroed as the lane is registered, so no mask net reaches the
       multipliers, and the latency is unchanged. The 8-chain unit meets
       the period with 215 ps before resizing (:doc:`timing`, Full design).
       No functional test fails without the change, because it moves the
       zeroing and leaves the outputs as they were. ``unit_front`` covers
       the zeroing at all three of its builds (``gram_direct`` drives every
       stream count), and the CI run given in the README passes with it.
   * - CI time
     - ``.ci/run`` sizes its jobs from the cores it may use, shares
       compiled objects through ccache and runs lint, elaboration and the
       proofs beside the simulations on 6 or more cores.
   * - Lint parameters
     - ``make lint`` named each build's parameters through a shell loop
       variable, which expands to no make variable, so it linted the
       default build once per entry of its list. It now expands the
       parameters in make (``make -n lint`` shows them) and lints every
       build before it fails. With them, Verilator failed on ``odd1`` (one
       stream) with UNSIGNED on the constant RU stream clamp of
       ``lgm_ingest``, since rewritten, and every build then shipped passed
       both tools.
