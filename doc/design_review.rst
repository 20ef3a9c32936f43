Design review
=============

The architecture was reviewed against the requirements before design
work, by working concrete cases through it: operations that meet on the
same state, full queues, errors and resets in mid-operation, and the
budgets. A second review of the plan added six cases. Every finding of
these two reviews was folded into the architecture and the specification.
The last column names the test or run that covers the finding.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Reuse after a per-packet carrier phase or gain step keeps the
       normalized correlation at one, so stored weights give rotated,
       fully confident LLRs. A noise rise is missed the same way.
     - high
     - The detector forms alpha = c / E_ref and trips outside the gain and
       SNR windows. The equalizer applies 1/alpha with the common phase.
     - Top-level cases ``short_delay_phase_flip``, ``short_delay_gain_step`` and ``short_delay_noise_rise`` (short delay only); random seed ``random_long_delay_1`` (phase flips and gain steps, mostly long delay); detector unit test ``unit_track``
   * - 2
     - Short delay, Nw = 2, 64 tones: a reuse packet's verdict is ready
       before the next bank finishes writing, so the packet would read a
       bank still being written.
     - high
     - A packet's data is admitted only when its bank is READY or LIVE.
     - Proofs ``bank_system`` and ``bank_wbuf`` (``make formal``); ``lgm_wbuf_checker`` in every top-level run; top-level case ``short_delay_static``
   * - 3
     - A bank written from a packet with an early TLAST opens a reuse
       window, so later clean packets lose their tail tones.
     - high
     - A bank with any framing error is not clean and serves only its
       writer. Long-delay banks come from one packet.
     - Sequencer unit test ``unclean_opener`` (short and long delay); top-level cases ``opener_tlast_early_short_delay`` and ``opener_tlast_early_long_delay`` (2x2 and 8x4) and ``opener_tlast_early_recompute_8x4``, where the packet after the unclean opener computes its own bank, and ``long_delay_store_tlast_early`` (2x2 and 8x4), whose unclean long-delay store is released without a build while the window goes on; ``chest_tlast_early`` checks the erased tail at recompute
   * - 4
     - Streams paired by counting TLASTs: one lost TLAST misaligns every
       later packet, and a soft reset with packets open pairs a new
       descriptor with stale beats.
     - high
     - Packet tags in the descriptor and both TUSERs, the tag rule, and
       the held newest data beat with an idle timeout.
     - Top-level cases ``chest_tlast_missing``, ``data_tlast_missing`` and ``unknown_tag_beats``; top-level tests ``soft_reset`` and ``hard_reset``; proofs ``order`` and ``recover``
   * - 5
     - A trip makes the next packet compute-now after its estimates went
       to the detector only, so it waits for a bank that is never
       written.
     - high
     - Role and bank are bound at the first estimate beat, and a reuse
       packet's first beat waits for the previous verdict.
     - Sequencer unit tests ``short_nw2_trip`` and ``long_trip``; top-level cases ``short_delay_jump``, ``long_delay_jump``, ``long_delay_jump_before_store``, ``long_delay_jump_at_store_8x4``, ``long_delay_jump_during_build_8x4`` and ``long_delay_jump_last_packet``; proof ``progress_gap`` through trips (bounded, 48 cycles)
   * - 6
     - An RU with one stream at 40 dB puts the loading on an unused
       diagonal, so block A spans 2^16 under one exponent and every
       single-stream tone is flagged.
     - high
     - Unused rows and columns of P are zeroed and their diagonals set to
       the largest active diagonal. Unused pivots are left out of the
       ratio.
     - Top-level cases ``ru_streams_mixed_snr0`` and ``ru_streams_mixed_snr40``; front-end unit test case ``ru_streams``
   * - 7
     - Long delay built from tone classes of Nw packets stalls estimates
       for a whole packet and can deadlock a source that sends estimates
       of q + 1 before the data of q.
     - high
     - Window packet 2 stores its normalized H, and the weights are built
       in place in the background.
     - Sequencer unit tests ``long_nw2`` and ``long_nw16`` (estimates ahead of data); top-level cases ``long_delay_static`` (Nw = 4), ``long_delay_nw2_windows`` and ``long_delay_nw16_windows`` (back-to-back windows, estimates ahead of data behind an LLR sink 25 % and 30 % ready at 2x2, builds late for the next window at 8x4) and random seed ``random_ld_faults_1`` (long-delay windows of Nw = 2 to 16 with faults); proof ``progress_gap`` through the long-delay hand-over (bounded, 48 cycles)
   * - 8
     - A pivot ratio on the loaded Gram matrix stays near 20 at 0 dB, so a
       condition number of 10,000 is never flagged at low SNR.
     - high
     - The condition estimate uses a reduced-precision LDL of the
       unloaded Gram matrix.
     - ``make accuracy`` (outside CI): every tone of the 1,000 and 10,000 bins flagged at 0 to 40 dB; inversion unit test ``cond_bins``
   * - 9
     - 12-bit weights with one exponent per tone reach only -33 dB and
       -29 dB at condition number 100.
     - high
     - 14-bit weight mantissas stored with the maximum in [1/2, 1) and
       shifted on read. The sweep forces condition bins 10, 30 and 100.
     - ``make widths`` on the model, then ``make accuracy`` on the RTL (both outside CI)
   * - 10
     - P rounded to 18 bits gives -27 dB and SINR errors up to 1.2 dB at
       condition number 100.
     - high
     - A path of at least 24 bits from P to R, split multiplies in three
       stages and a reciprocal seed of about 10 bits.
     - ``make widths`` on the model, then ``make accuracy`` on the RTL (both outside CI); ``make -C syn full-lgm_inv4`` times the split multiplies, but it has not been run since the trace estimate (Known issues, Condition estimate timing)
   * - 11
     - An LLR check against the float LLR cannot pass as stated for small
       LLRs, because one LSB is more than 1 dB below 8 LSB.
     - high
     - LLR magnitudes truncate toward zero, and the check is
       ``|L_hw| <= 10^(1/20) |L_float| + 1 LSB`` after the same saturation.
     - ``make accuracy`` (outside CI, LLR check over every bin)
   * - 12
     - A 128-entry Q delay is shorter than the preprocessing latency, so
       every tone would meet the wrong R.
     - medium
     - The depth is derived from the stage counts and checked at
       elaboration, and tone tags are checked at the join.
     - Elaboration checks in ``lgm_wgen`` and ``lgm_inv4``; ``lgm_wgen_checker`` at the join in every top-level run

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 2.1
     - A noise rise on one chain of a reuse packet leaves s_ref unchanged,
       so the detector does not trip and LLRs are about 11 dB too strong.
     - high
     - The detector compares every active chain's noise variance with the
       bank's, scaled by ``|alpha|^2``, and trips outside the SNR window.
     - Detector unit test ``unit_track`` (noise rise of four times on one chain trips); top-level case ``short_delay_noise_rise``
   * - 2.2
     - Raising a 2x2 determinant to its floor lowers R and the MSE, so the
       reported SINR rises on a singular channel.
     - high
     - A floored determinant forces the SINR of every active stream of the
       tone to the lower clamp, and the tone stays flagged.
     - Weight-generator unit test ``unit_wgen`` (floored tones carry the lower clamp); inversion unit test ``det_floor``
   * - 2.3
     - A context or policy change during a long-delay window needs a free
       bank while the build and the live bank hold both.
     - high
     - Every fall-back to compute-now ends the window as a trip does: the
       build is stopped and discarded and the live bank is freed when its
       last packet drains.
     - Sequencer unit test ``ctx_change_long``; top-level test
       ``reuse_fallback`` (a chain-mask change and a recompute packet inside
       a long-delay window)
   * - 2.4
     - Estimate or data beats that arrive before their descriptor is
       accepted match no packet and are dropped.
     - high
     - A beat that matches no packet is held while a descriptor with its
       tag is waiting or in validation, and decided only after that
       descriptor is accepted. Any other such beat is dropped and counted
       (row 6.1).
     - Sequencer unit tests ``early_data`` and ``data_before_desc``; top-level case ``unknown_tag_beats``
   * - 2.5
     - Soft reset drops TVALID in mid-transfer and leaves an output packet
       without TLAST, so the sink merges two packets.
     - high
     - A presented output beat is held until accepted, and an open packet
       is closed by a flush beat with TLAST.
     - Top-level test ``soft_reset`` (held beat, closing beat with TLAST); back-end unit tests ``soft_reset`` and ``soft_reset_ru``
   * - 2.6
     - An estimate dropout spanning one whole packet leaves that packet
       unopened, so every later packet waits behind it.
     - high
     - A beat with the tag of any later accepted packet closes every
       packet before it and marks their estimates missing.
     - Sequencer unit test ``est_dropout``; top-level case ``chest_closed_short``

Changes after the review
------------------------

Two changes to the inversion were made while the RTL was written, because
the planned method missed a target on the model. Both were then reviewed
against the requirements and the specification in the same way as the plan.
A third change, the trace estimate, fixes row 3.1 below. It was reviewed
in the same way afterwards, with the results under Review of the trace
estimate.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Change
     - Reason
     - Covered by
   * - X = C adj(A) / det(A) and Y from adj(E), instead of multiplying by a
       rounded A^-1
     - Rounding A^-1 first left the condition-100, 40 dB bin at -40.3 dB
     - Inversion unit test, ``make accuracy``
   * - Condition estimate from max diag(P0) times max diag(P0^-1), instead of
       the LDL pivot ratio
     - The LDL pivot ratio of condition-1,000 channels fell to 94 with P0 at
       16 bits (100 in exact arithmetic), below the 692 that condition-30
       channels reach (``make widths``)
     - Inversion unit test ``cond_bins``, ``make accuracy``
   * - Condition estimate from tr(P0) tr(P0^-1), instead of max diag(P0)
       times max diag(P0^-1)
     - Row 3.1 below
     - As row 3.1

The review worked the following cases through both changes on the
bit-accurate model and with NumPy: two identical columns inside A and
across A and D, so that A or E is singular, at 0 to 40 dB and at a zero
noise variance; a floored and a zero determinant, with LOAD_FLOOR and
DET_FLOOR from their reset values down to 0; one chain at zero beside one
at full scale; input block exponents at both ends of their 8-bit range;
PIVOT_LIMIT at its reset value, at 0 and at 0xFFFF, and an estimate equal
to the limit; channels of condition number 10 to 10,000 in random singular
bases and in bases that spread the weak direction evenly over the streams;
and the SINR clamp, the zero-MSE rule and the unbiasing gain of floored,
invalid and ill-conditioned tones. The widths and exponent ranges of the
inversion chapter were recomputed and hold.

The adjugate form showed no fault in these cases. A positive determinant
raised to the floor gives the inverse of a Gram matrix whose block A or E
is scaled up, and every floored tone takes the lower SINR clamp. The flag
falls exactly on the specified side of the limit. A tone whose estimate
equals PIVOT_LIMIT is flagged and a limit one step higher clears it, a
limit of 0 flags every tone, and at 0xFFFF only the tones whose inversion
of P0 fails were flagged. Row 3.2 lies in the determinant floor, which the
adjugate form keeps from the method it replaced. The condition estimate
fails in row 3.1. Both rows are fixed in the inversion chapter, the model
and ``lgm_inv4``.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 3.1
     - An 8x4 channel whose weak direction is spread evenly over the four
       streams is not flagged at the reset PIVOT_LIMIT of 1,000. The 16-bit
       condition path cannot resolve the weak direction, and the diagonal
       product lies up to 16 times below cond(P0), so the estimate is 733
       at condition number 999 and 986 at 10,450. Just above condition
       number 100 most such tones are missed even in exact arithmetic,
       where the estimate can be as low as cond(H)^2 / 16 (636 at 110).
       The SINRs of these tones stay within 0.2 dB of the float values at
       0 to 40 dB.
     - medium
     - The estimate is the product of the traces of P0 and of its inverse
       over the active streams, which lies between cond(P0) and n^2
       cond(P0) whatever the singular bases. P0 stays at 16 bits, and the
       reset PIVOT_LIMIT is 2,048 (``0xAC00``). With the specified
       arithmetic the smallest estimate at condition number 1,000 and
       10,000 is 13,780 and the largest at 10 is 317. The three failing
       channels now give 10,168, 11,192 and 15,264. The one-weak-direction
       channels of the condition-30 bin are flagged, so their LLRs are
       derated.
     - Model test ``model_cond_equal_basis``, inversion unit case
       ``inv_cond_equal_basis``, top-level cases ``cond_equal_basis`` and
       ``cond_equal_basis_8x4``, and ``make accuracy``, whose bins draw
       every fourth channel with the weak direction spread evenly
   * - 3.2
     - Columns 0 and 2 of a full-scale 8x4 channel are equal, the noise
       variance is 0 and LOAD_FLOOR is one step below its reset value
       (2^-21). D - XB leaves the pivot of stream 2 in E at the rounding
       level of 24 bits, the determinant of E stays above DET_FLOOR, and the
       tone is neither floored nor invalid. Streams 0 and 2 report a SINR of
       3.5 dB after the derate, where two equal columns allow at most 0 dB.
       With LOAD_FLOOR at 0 the MSE is zero and both take the upper clamp,
       36 dB too high after the derate. At the reset LOAD_FLOOR the derate
       alone keeps them at 0 dB.
     - high
     - Mark E floored when a diagonal entry of D - XB falls below 2^-18 of
       the same entry of D, so that the tone takes the lower SINR clamp as
       for a floored determinant. On the model every tone of the failing
       case has a ratio of 2^-19.7 or less at every LOAD_FLOOR, while 750
       accuracy channels per bin, up to condition number 10,000 at 0 to
       40 dB, stay above 2^-13.7.
     - Model test ``model_singular_low_load`` (``dv/model/inv_corners.py``)
       and inversion unit test ``inv_cancelled_pivot``

Review of the trace estimate
----------------------------

The trace estimate was reviewed against the requirements and the inversion
chapter. The review worked channels of condition number 10 to 10,000 in
random, log-spaced, one to three weak and evenly spread bases at one to four
active streams, LOAD_FLOOR from 0 to 0x00400000, PIVOT_LIMIT at 0, at its
reset, at 0xFFFF and at an estimate equal to the limit, the two-stream build
against the block path, a zero noise variance, one masked chain beside one
at full scale, and the ends of the sums, shifts and float conversion, all
on the bit-accurate model. Every tone above condition number 100 at the
reset registers was flagged. Three faults were found and fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 4.1
     - Columns 0 and 2 of an 8x4 channel are equal and LOAD_FLOOR is
       0x00080000 (2^-11, the loading of a tone near 27 dB). The floor in
       P0 lifts the zero eigenvalue of the Gram matrix to 2^-11, so the
       trace product is 1,625 (1,622 after rounding), below the reset
       PIVOT_LIMIT, and the tone is not flagged at any SNR. At that floor
       19 of 300 channels of condition number 10,000 were also missed.
     - medium
     - Form P0 without the loading floor (``P0_kk = G_kk``), so that
       cond(P0) is cond(H)^2 for any LOAD_FLOOR. The reset floor lies below
       one LSB of the 16-bit P0, so no estimate of the sweep changes.
     - Model test ``model_equal_columns_load``, inversion unit case
       ``inv_cond_chosen`` and top-level case
       ``equal_columns_high_load_8x4`` (26 equal-column tones at LOAD_FLOOR
       0x00080000, all flagged)
   * - 4.2
     - The chapter gave a margin of about 6 on each side of the reset
       limit. Two weak directions at condition number 10 give 413 (a factor
       of 5.0), and a channel at condition number 1,044 found by moving H
       one LSB at a time gives 4,509 (a factor of 2.2), because the 16-bit
       Schur complement lifts its weak eigenvalue about eight times.
     - low
     - State the measured margins of about 5 and 2 in the inversion and
       accuracy chapters. No tone above condition number 100 was found
       below the limit.
     - Model test ``model_chosen_channels``, inversion unit case
       ``inv_cond_chosen`` and ``dv/model/cond_ranges.py``, which prints the
       range of every bin
   * - 4.3
     - The chapter said that a tone with one active stream has an estimate
       of 1. After rounding it lies within 2^-12 of 1, so at PIVOT_LIMIT
       0x8000 (1.0) 989 of the 8,192 normalized diagonals flag the tone
       and the rest do not.
     - low
     - State the rounding in the inversion chapter and in the PIVOT_LIMIT
       row, with 0 as the limit that flags every tone.
     - Model test ``model_one_stream`` (all 8,192 diagonals at 0x7FFF,
       0x8000 and 0x8001)

Cancelled-pivot threshold
-------------------------

The float LLR check of the saturated and singular probes found one more
fault in the inversion, which a trace of the failing tones in the model
against float64 placed in the back half of the block method.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 5.1
     - Columns 0 and 2 of an 8x4 channel are equal at full scale and
       columns 1 and 3 sit about 30 dB lower. E cancels to 2^-17 or 2^-18
       of D, which passes the 2^-18 test of row 3.2, and the entries of R
       for streams 1 and 3 keep 3 to 6 bits. Their SINR matches the float
       SINR, but their symbols are up to 15 dB worse than the float MSE,
       so some LLRs exceed the float bound (1 of 3,328 at the reset
       ILL_DERATE and 26 of 14,336 at 255).
     - medium
     - Raise the cancelled-pivot threshold to 2^-16 of D, so that these
       tones take the lower SINR clamp. Only tones at a loaded condition
       number of 2^16 or more can be floored, and the accuracy cases are
       unchanged. The weak streams lose their soft bits, and 28-bit E^-1,
       Z, F and R would keep them.
     - Top-level probes ``probe_sat_equal_columns_8x4`` and
       ``probe_singular_derate_max_8x4``, inversion unit case
       ``inv_cancel_band`` and model test ``model_selftest``

Held beats, reuse SINR and unclean banks
----------------------------------------

Three faults were found against the requirements after the changes above,
and the fixes to the first two change the architecture. The changed
specification was reviewed again against the requirements, by working
cases through the hold rule, the derate and the bank release, which gave
rows 6.4 to 6.6.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 6.1
     - A leftover estimate or data beat of an ended or flushed packet is held
       while a fifth descriptor waits behind four packets in flight. The
       packets behind it on its stream cannot end, none leaves and the
       descriptor is never taken (STATUS 0x440, 0xa40, 0x140).
     - high
     - Hold such a beat only while the waiting or validating descriptor
       carries its tag, and let a held beat close the packets still open on
       its stream, as a later packet's beat does. Drop and count every other
       beat of an unknown tag.
     - Top-level cases ``hold_ended_chest_beat_*``,
       ``hold_early_data_last_*``, ``hold_waiting_tag_*`` and test
       ``flush_leftover`` at 1 x 1 and 8 x 4, sequencer unit tests
       ``ended_tag_est`` and ``ended_tag_data``, proofs ``drop_data``,
       ``drop_chest`` and ``drop_ingest``
   * - 6.2
     - A reuse packet sent through 0.72 H passes the detector and is
       demapped with the bank's SINR, 2.8 dB above what its own channel
       supports, so 11 to 22 of its 256 LLRs exceed the float bound.
     - high
     - The detector forms a derate d = min over chains of
       256 min(1, ``|alpha|^2 n_ref / n``), held with 1/alpha, and the
       equalizer scales the SINR code of every stream by it, so the LLR scale
       and the SINR summary follow the gain and noise step.
     - Probes ``probe_reuse_gain_step_*``, ``probe_reuse_noise_rise_*``,
       detector unit cases ``derate_*``, back-end unit cases ``derate``
       and ``derate_2x2``
   * - 6.3
     - After a window packet Nw whose new bank is not clean, the next clean
       packet falls back to compute-now and waits 103 to 107 cycles for a FREE bank,
       against 64.
     - medium
     - A build that no packet will read is discarded once the window
       packet's verdict passes, and the next compute-now packet takes its
       bank at once. The weight store takes a write only with the packet tag
       the bank was claimed with and drops the discarded build's writes up to
       its end of job. The clean packet is taken after 48 cycles at 1 chain,
       at 8 x 4 and at 4,096 tones.
     - Top-level cases ``recover_unclean_window_one``, ``_8x4`` and ``_e2e``,
       sequencer unit tests
       ``fill_unclean`` and ``fill_mismatch``, proofs ``bank_system`` and
       ``bank_ru``
   * - 6.4
     - A gain step on one stream (column 3 of H at 0.5) or on half the band
       passes the reset windows, and the derate follows the mean step, so
       up to 74 of 384 64-QAM LLRs exceed the float bound, one with the
       wrong sign at -128.
     - high
     - The residual test and the cell test of the detector trip such a
       packet (rows 7.1 to 7.8 and 8.1), so its tones are erased with
       reason 8.
     - Top-level probes ``probe_reuse_one_stream_step_small`` and
       ``probe_reuse_half_band_step_small``, which failed on 24 and 28 of
       256 LLRs before the residual test and now trip packet 1 (rho 10.9
       and 9.92, cell parts 64 and 45 times the cell limit,
       ``python3 dv/model/probe_residual.py``)
   * - 6.5
     - The reset paragraph said that a beat in the first cycle after reset
       is accepted normally, which a beat of the waiting descriptor's tag is
       not.
     - low
     - It now refers to the rules of Packets, tags and order.
     - Top-level tests ``reset_window`` and ``enable_waits`` (stray beats
       beside a descriptor that waits for ENABLE)
   * - 6.6
     - A leftover beat that carries the tag of the waiting descriptor cannot
       be told from that packet's own beat.
     - low
     - No fix (:doc:`known_issues`). The interface specification tells you
       to reuse a tag only once the upstream has stopped sending the old
       packet.
     - None

Residual trip, SINR ceiling and idle status
-------------------------------------------

The residual trip of the detector was reviewed against the requirements and
the detector chapter on the bit-accurate model. The cases were zero noise
registers, chains with different noise, RUs with fewer streams than the
build, short packets, long-delay window packet 2, the last packet of a
short-delay window, estimates with independent noise, pure gain and phase
steps at low amplitude, and changes confined to a few tones. The cut of the
sums to 28 bits holds up to 40 dB. Over 1,500 gain and phase steps of 8 x 4
estimates at 64 samples, its error at 40 dB is at most 6 % of the limit of
that time, which was 1/128 of the present limit, so it neither trips a
clean packet nor hides a change there. It grows with the SNR and decided
the verdict of some steps from about 55 dB under that limit. The sums, D
and ``Nq`` stay inside their stated widths. The rows give the limit of that
time where their figures depend on it, and rows 8.1 to 8.15 review the
present rule.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 7.1
     - 8 x 4, 64 tones of 16-QAM at 25 dB, short or long delay, eight
       packets through one channel, each with its own estimate carrying
       independent noise of n/256 per entry. The estimates are 24 dB
       cleaner than the data, and a float receiver that uses the bank's
       estimate has no LLR over the bound, as with its own. R is about four
       times the limit, so every reuse packet trips and all its tones are
       erased, which loses half the packets. The rule trips once the
       estimate error per entry exceeds about n / (256 N_s).
     - high
     - The limit is now the noise itself (rho = 1), and a packet that
       passes is derated by the bin of its residual. Errors of n/64 give
       rho of 0.116 to 0.139 and no trip. Errors of n/8 per entry at four streams still trip 7 of 19
       reuse packets, and n/4 trips every one (:doc:`known_issues`, Reuse
       with noisy estimates, and row 8.2).
     - Probes ``probe_reuse_estimate_error_8x4_*`` and
       ``probe_reuse_estimate_error_one_*`` (n/16), and the sweep of n/4
       to n/64 of ``python3 dv/model/probe_residual.py``
   * - 7.2
     - 8 x 4, 16 tones of 16-QAM, chain 0 at 30 dB and chains 1 to 7 at
       0 dB. The reuse packet's channel has 4.5 % of row 0 replaced by a
       new row. R is 0.66 to 0.96 of the limit, because the limit sums
       the noise of every chain, so the packet passes with d = 254. In 7
       of 8 seeds 1 to 16 of 1,024 LLRs exceed the bound, up to 30 where
       the float LLR is 8.6, with the SINR up to 5.4 dB above the float
       SINR. With every chain at 30 dB the same change gives 700 times
       the limit.
     - high
     - Measure each chain's residual against its own noise, by forming
       the sums from estimates whitened with the chains' scales and
       comparing R with S N_c s_ref / 128.
     - Detector unit cases ``quiet_chain_unchanged`` and
       ``quiet_chain_row_change`` (``unit_track``)
   * - 7.3
     - 1 x 1, 1,024 tones of 16-QAM at 25 dB, so the detector samples
       every 16th tone. The reuse packet's tones 82 to 95 are shifted by a
       common error of -10 dB. No sampled tone changes, R is zero, and 25
       and 60 LLRs of the changed tones exceed the bound, up to -128 where
       the float LLR is -46.3. With tones 72 to 87 shifted so that R is
       0.9 of the limit, 15 to 30 of their 256 LLRs exceed it in every
       seed, because one sample may carry half the noise.
     - high
     - None. A limit per sample or per group of samples, and denser
       sampling, would catch it and are not in the design. The cell test
       covers a quarter band at a time (row 8.5). Listed as a weakness
       (Changes confined to a few sampled tones or a small RU).
     - None, a weakness in the known issues
   * - 7.4
     - 8 x 4, 16 tones of 16-QAM, estimates of RMS 256 LSB at 40 dB (or 128
       LSB at 30 dB). A reuse packet through 0.72 H, or through H turned by
       a common phase, trips at 3.2 to 3.6 times the limit (1.3 at 30 dB)
       from the rounding of its estimates to 16 bits, and is erased. At
       16-QAM it would have met the bound, but at 4096-QAM the same steps
       exceed it (row 7.8), so the trip keeps the soft bits sane and only
       reuse is lost. With every noise register at zero the limit falls to
       the noise floor, and every gain or phase step trips.
     - low
     - State the rule. Under the present limit a pure step trips on the
       rounding alone when the smallest noise variance is below about
       ``N_s / 6`` LSB^2 (detector chapter, Verdict), and at 40 dB the
       estimates of RMS 2^-5, 2^-7 and 2^-8 of full scale pass. The
       interface chapter states the trip with every noise register zero
       (Weight policy).
     - Detector unit cases ``rounding_rms_*`` (``unit_track``)
   * - 7.5
     - 8 x 4 build, an RU of one stream at 25 dB, and estimates whose unused
       columns 1 to 3 carry independent values of RMS 8 LSB, 54 dB below
       column 0. The equalizer never reads those columns, but they enter R
       at 1.05 times the limit, and the unchanged channel trips.
     - medium
     - The tap zeroes every stream column at or above the tone's RU stream
       count (front-end chapter, Masking), so unused columns never enter
       the sums.
     - Probes ``probe_reuse_unused_columns_8x4_*`` (rho 0, no trip),
       front-end unit case ``tap_ru_mask`` (``unit_front``)
   * - 7.6
     - The detector chapter said that zero noise on every taking-part chain
       gives Q = 0. The verdict takes the effective variances, which are
       never below NOISE_FLOOR, so Q is never zero.
     - low
     - State that zero noise registers give the floor, so that the limit is
       ``S_a N_c 2^-38`` of full scale squared under the present rule
       (row 7.4).
     - Detector unit cases ``silent_*`` (``unit_track``)
   * - 7.7
     - The limit then took N_c times the smallest variance in place of the
       sum. 8 x 4, 16 tones of 16-QAM, chains 0 to 6 at 25 dB and chain 7
       at -5 dB, two packets through one channel, each chain's estimate
       carrying independent noise 36 dB below that chain's own noise. R is
       22 to 38 times the limit, because the noisy chain's estimate error
       is measured against the quiet chains' noise, so the unchanged
       channel trips and is erased. With chain 7 at 25 dB, R is 0.26 of
       the limit. Under the present limit of rho = 1, 128 times that limit,
       R is 0.17 to 0.30 of it and the packet passes.
     - high
     - None. Whitening each chain's estimates with its scale before the
       sums would measure every chain against its own noise (and cover row
       7.2 too) and is not in the design. Listed as a weakness (Chains with
       unequal noise, and row 8.3).
     - None, a weakness in the known issues
   * - 7.8
     - The limit then added K, four LSB^2 for each chain and sample at
       four streams, for the rounding of the estimates. 8 x 4, 16 tones
       of 4096-QAM, estimates of RMS 128 LSB at 40 dB, and a new channel
       mixed in at 4 x 10^-5 of the power. The noise term is 0.05 LSB^2,
       so K sets the limit, R is 0.76 to 0.82 of it, and 303 to 455 of
       6,144 LLRs exceed the bound. Pure gain and phase steps at that
       amplitude pass as intended and still exceed it on 65 to 112 LLRs,
       because the rounding of the new estimates is itself a change of
       shape near the noise. Identical estimates give none.
     - medium
     - Keep the limit at the noise term, without K. A derate that counted
       R as noise left 16 to 22 LLRs over on this case under that limit,
       and 22 to 34 for a pure phase turn. The present rule derates a
       passing packet by the bin of its residual, and this case has not
       been run under it.
     - Detector unit cases ``rounding_rms_*`` for the pure steps
       (``unit_track``). The mixed channel has no test of its own. Without
       K its R is the same against a limit set by the 0.05 LSB^2 noise term
       alone, so it trips.

The ceiling on the LLR scale of ill-conditioned tones was worked through
the equal-column draw of the accuracy chapter at one to 12 bits per symbol,
ILL_DERATE 0, 1, 0x40 and 0xFF and LLR_SCALE from 0x40 to 0x400, and through
two equal pairs, three equal columns, a nearly equal column, equal columns
without full-scale tones, a three-stream RU and the 4 x 3 build. None of
these left an LLR over the bound at the reset ILL_DERATE. Above an
LLR_SCALE of 0x1000 well-conditioned packets exceed the bound as well, so
the ceiling is not the cause there. The idle status was worked through the
long-delay build, a discarded build and a bank claimed while it drains, a
flush, a soft reset and a long-delay store with a framing error. IDLE stays
clear in each until the last weight is written, and only the wording of
the register row was at fault (row 7.10).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 7.9
     - 8 x 4, 32 tones, ILL_DERATE 0xFF, column 2 equal to column 0 turned
       by a random phase and scaled by 0.7, odd tones at full scale, 20 to
       40 dB. In 3 of 750 packets one LLR of the pair's first stream
       exceeds the bound by less than 0.03 LSB, for example 4 where the
       float LLR is 2.67. The pair's symbols differ from the float64 MMSE
       by about 0.2 at a SINR of 3 dB, because the loading splits a
       collinear pair differently, and the ceiling does not reach a 3 dB
       stream. ILL_DERATE up to 0xE0 leaves none over.
     - low
     - The ILL_DERATE row stated that values above 0xE0 can leave the
       LLRs of a collinear pair up to 1 LSB over the bound. With the row
       shift and the ceiling of every tone, the 752-packet draw of the
       accuracy chapter at 20 to 40 dB has no LLR over the bound at
       ILL_DERATE 0x40, 0xE1, 0xF0 and 0xFF, and the register table no
       longer carries that sentence. The draw of this row has not been run
       again in its own form.
     - ``python3 dv/model/probe_collinear.py --packets 752 --snr 20 40
       --seed derate --ill-derate 0xFF`` (and 0x40, 0xE1, 0xF0), top-level
       probe ``probe_collinear_derate_max_8x4``
   * - 7.10
     - The IDLE row of STATUS says that a discarded build runs until the
       weight store has taken its last weight word. The weight store drops
       the words of a discarded build up to its end of job, and a discarded
       long-delay build stops reading tones, so no last word is taken.
     - low
     - Say that a build runs until its end of job reaches the weight store.
     - None

Residual bins, RU-masked tap and row shift
------------------------------------------

The residual derate with its bins, the RU mask of the detector tap and the
row shift of the weights were reviewed against the requirements and the
detector, front-end, weight generator and back-end chapters. The cases were
worked on a float64 model of the detector rule and on the bit-accurate
model with each change in place, at a residual limit of rho = 2 and without
a cell test or a ceiling for unflagged tones. The cell test, the limit of
rho = 1, the count ``S_a`` of samples that carry an estimate, the ceiling
of every tone's LLR scale, the split of the gain product and the gain
carried as c = MSE / (1 - MSE) were then added.
The Fix column gives what the tree holds now, and the figures of the last
column come from ``python3 dv/model/probe_residual.py`` and
``python3 dv/model/probe_collinear.py`` on it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 8.1
     - 8 x 4 and one chain, 16 tones, windows at reset: stream 1 at 0.72,
       tones 8 to 15 at 0.72, or a new channel mixed in at 5 %, at 8 to
       16 dB (8 x 4) and 4 to 18 dB (one chain). These shape changes
       stayed below rho = 2, and the derate 1/(1 + rho) did not keep their
       LLRs within the bound (69 of 3,072 over for the stream step at
       12 dB in the bit-accurate model), because a residual along the
       channel's own columns is combined coherently and a gain error is a
       bias.
     - high
     - The cell test trips when the gain that fits one stream column over
       one quarter band removes more than ``S_a N_c n_min / 32`` of the
       residual, and the residual limit is rho = 1 (detector chapter,
       Verdict). At 24 dB the stream and band steps exceed the cell limit
       50 to 116 times at 8 x 4 and 22 to 68 times at one chain, and the
       mix exceeds the residual limit 5.4 to 58 times. A change at low
       enough SNR still passes (:doc:`known_issues`, Shape changes at low
       SNR).
     - Probes ``probe_reuse_column_step_8x4_*``,
       ``probe_reuse_band_step_*``, ``probe_reuse_mix_*``,
       ``probe_reuse_one_stream_step_small`` and
       ``probe_reuse_half_band_step_small`` (every changed packet trips);
       detector unit cases ``cell_stream_step``, ``cell_band_step`` and
       ``cell_band_phase`` (``unit_track``)
   * - 8.2
     - 8 x 1, 8 x 2 and 8 x 4, an unchanged channel at 24 dB, estimate
       errors of n / N_s per entry in both packets, which a least-squares
       estimate from N_s training symbols without smoothing has. About
       half of the reuse packets tripped at rho = 2 and were erased.
     - high
     - No fix, listed as a weakness (Reuse with noisy estimates). At the
       present limit errors of n/8 per entry at 8 x 4 trip 7 of 19 reuse
       packets (rho 0.930 to 1.09), and n/4 trips all 16 (rho 1.88 to
       2.17).
     - Probes ``probe_reuse_estimate_error_8x4_*`` and
       ``probe_reuse_estimate_error_one_*``, and the sweep of n/4 to n/64
       of ``python3 dv/model/probe_residual.py``
   * - 8.3
     - 8 x 4, an unchanged channel, chain 0 at 24 dB and chains 1 to 7
       10 dB noisier, each chain's estimate error at ``n_r / 16``. The
       limit follows the quietest chain while each error follows its own
       chain's noise, so every reuse packet tripped.
     - high
     - No fix, listed as a weakness (Chains with unequal noise).
       Weighting each chain's entries by ``sqrt(n_min / n_r)`` before the
       sums would avoid it.
     - None. Detector unit cases ``quiet_chain_unchanged`` and
       ``quiet_chain_row_change`` check the quietest-chain limit itself
   * - 8.4
     - 8 x 4, 16 tones, an RU on tones 0 to 3 or 0 to 7 and the rest in no
       RU, or RUs of one and four streams. The sample count S took the
       tones outside every RU, whose entries the tap zeroes, so a change in
       the RU was diluted and passed with LLRs over the bound. A packet
       whose RUs hold no sampled tone has ``E_ref = 0`` and trips.
     - high
     - ``S_a`` counts only the samples in which an entry of either estimate
       is nonzero (detector chapter, Sums), and the cell test looks at
       each quarter band alone. A tone of a one-stream RU still weighs as
       much as a tone of a four-stream RU, and a packet whose RUs hold no
       sampled tone still trips (:doc:`known_issues`, Changes confined to a
       few sampled tones or a small RU).
     - Detector unit cases ``empty_band_*`` and ``no_active_sample``
       (``unit_track``), probes ``probe_reuse_unused_columns_8x4_*``
   * - 8.5
     - 1 x 1, 16 tones, tones 14 and 15 scaled by 0.5, errors n/64,
       16-QAM. At rho = 2 one sampled tone of 64 could carry 128 noise
       powers before the packet tripped, and 52 of 1,856 LLRs were over
       the bound at 18 dB.
     - high
     - Partly. The limit of rho = 1 halves that to 64 noise powers on one
       sample, and the cell test sees a change through the gain of its
       quarter band. The rest is listed as a weakness (Changes confined to
       a few sampled tones or a small RU).
     - None for a change on one or two samples
   * - 8.6
     - 8 x 4 and 1 x 1, every noise register zero, a pure gain step to
       0.72. The smallest variance is the reset NOISE_FLOOR, 2^-8 LSB^2,
       so the 16-bit rounding of the estimates trips every reuse packet,
       which the chapters did not state.
     - medium
     - No change of behaviour. The detector chapter (Verdict) and the
       interface chapter (Weight policy) state the trip, and the known
       issues list it with the trip of an exact sign flip on the cell test
       (Rounding of the estimates at the noise floor).
     - Detector unit cases ``silent_*`` and ``rounding_rms_*``
       (``unit_track``)
   * - 8.7
     - 8 x 4, an unchanged channel at 24 dB, estimate errors of n/16. The
       derate counts the errors of both estimates, although the data see
       only the bank's, so the reuse packets report a SINR below that of a
       compute-now packet.
     - medium
     - No fix, listed as a weakness (Residual derate of both estimates'
       errors). The interface chapter states that a reuse packet of an
       unchanged channel reports a lower SINR. At n/16 the packets take
       bins 5 and 6 (``d_x`` 170 and 128), 1.8 or 3.0 dB.
     - Probes ``probe_reuse_estimate_error_8x4_*`` (d of 127 to 170)
   * - 8.8
     - The place of the product ``d = floor(d_n d_x / 256)`` and of the
       bin index between the residual test and the derate was not given.
     - low
     - ``lgm_track_residual`` chooses ``d_x`` and ``lgm_track_decide``
       multiplies ``d_n`` by it in the last verdict cycle, so V stays 33
       (detector chapter, Structure).
     - Detector unit test ``unit_track`` (verdict latency and the derate
       of every verdict)
   * - 8.9
     - The detector chapter gave a derate of about 1.8 dB at errors of
       ``n_min / 16``, where rho falls on both sides of 0.5.
     - low
     - The chapter gives 1.8 dB (bin 5) or 3 dB (bin 6).
     - ``python3 dv/model/probe_residual.py`` (rho 0.465 to 0.555, bins 5
       and 6)
   * - 8.10
     - ``IngestTapLatency`` 2 moves every verdict one cycle later relative
       to the consumed estimate beat, and no port-level figure was given.
     - medium
     - The detector chapter (Timing) gives 35 cycles from the consumed
       ``eoj`` slot to the verdict. The sequencer proofs take the verdict
       from their environment within ``ENV_VERDICT_CYCLES`` and hold no
       detector latency. ``make recovery`` has not been run since the
       change, and the layout of ``lgm_ingest`` predates it
       (:doc:`known_issues`, Layout).
     - Front-end unit case ``tap_ru_mask`` (``unit_front``) and every
       top-level run
   * - 8.11
     - The front-end chapter described the RU lookup inside the tone path
       to ``lgm_gram``, which a ``RoleDetect`` job does not feed.
     - low
     - The lookup runs for every role that feeds the tap (front-end
       chapter, Masking), and a dummy slot or a tone in no RU has every
       stream column zero on the tap.
     - Front-end unit case ``tap_ru_mask`` (``unit_front``)
   * - 8.12
     - Tones beside a near-collinear pair: column 2 a turned 0.7 copy of
       column 0, odd tones clipped to full scale, 35 to 42 dB. With the row
       shift alone, 7 of 974,208 LLRs of unflagged tones were still over
       the bound, on symbols within half a step of a decision boundary.
     - high
     - Every tone limits its LLR scale by a ceiling from its bits per
       symbol (back-end chapter, LLR scale), and a flagged tone by
       min(that, 64). Neither the 512-packet draw at 35 to 40 dB nor the
       752-packet draw at 20 to 40 dB leaves an LLR over the bound.
     - ``python3 dv/model/probe_collinear.py`` (512 and 752 packets), probes
       ``probe_collinear_*`` (0 of 57,728 over in the model)
   * - 8.13
     - The gain product of the equalizer is wider than 32 bits (52 bits
       for ``acc_k * M`` of the gain 1 + c), and no split was given against
       the rule of one add of at most 32 bits per stage.
     - medium
     - Stage 15 registers the products of M with the signed high 18 and
       the unsigned low 17 bits of ``acc_k``, and stage 16 joins them with
       one 35-bit add whose second operand has 17 bits, a single carry
       chain like the final add of a two-stage complex multiply (back-end
       chapter, Structure and stage table).
     - Back-end unit case ``scaling`` (``unit_back``)
   * - 8.14
     - A stream with ``1 - MSE`` below 2^-21 and a row shift of 5. The
       unshifted gain code saturated before the row shift was subtracted
       from its exponent, so its gain exponent was 26 where 30 was
       representable.
     - low
     - The row shift has its own field beside the c code (weight generator
       chapter, MSE, SINR and gain, step 11), so saturation and row shift
       no longer meet. Such a stream has SINR code 0, raised to
       ``sinr_min``, so its LLRs are close to zero whatever its gain.
     - Weight generator unit test ``unit_wgen`` (row shift tones and the c
       exponents 0, 1 and 31)
   * - 8.15
     - The requirements name weights with a per-tone exponent. The word
       keeps one exponent per tone and carries a shift per stream in the
       gain field, and no review row covered the three changes.
     - low
     - This section. The weight generator chapter states the tone
       exponent and the row shift of every stream (Weights).
     - Weight generator unit test ``unit_wgen``
   * - 8.16
     - Column 2 a turned copy of column 0 at 0.99, 35 to 40 dB, 16-QAM.
       An unflagged tone (condition number 10.9) whose stream 2 has a SINR
       of 33.4 dB gave an LLR of -3 where the float LLR is -1.22, 0.63 LSB
       over the bound, because the gain 1 / (1 - MSE) = 1.00045 was held
       as 1.0 by its 11-bit fraction while the ceiling of the LLR scale
       already spent the 1 LSB allowance on the rounding of x and u.
     - high
     - The gain is carried as c = MSE / (1 - MSE) beside the row shift, and
       the equalizer applies 1 + c to 17 bits (weight generator chapter,
       MSE, SINR and gain, steps 10 and 11, and back-end chapter, step 5),
       so 1 + c lies within 2^-6 / SINR + 2^-16 of the gain. The same draw
       of 1,024 packets leaves no LLR over the bound.
     - Probes ``probe_copy_full_tone_8x4`` and
       ``probe_collinear_gain_fraction_8x4``, ``python3
       dv/model/probe_sweep.py --draw copy99`` (1,024 packets), model
       self-test of the gain
