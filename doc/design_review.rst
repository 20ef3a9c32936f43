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
       its end of job. The clean packet is taken after 47 cycles at 1 chain,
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
     - None in the design yet. Per-stream and per-sub-band detector sums
       that trip the verdict would catch it (:doc:`known_issues`).
     - Top-level probes ``probe_reuse_one_stream_step_small`` and
       ``probe_reuse_half_band_step_small``, which fail on 24 and 28 of
       256 LLRs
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
estimates at 64 samples, its error is at most 6 % of the limit at 40 dB, so
it neither trips a clean packet nor hides a change there. It grows with the
SNR and decides the verdict of some steps from about 55 dB. The sums, D and
``Nq`` stay inside their stated widths.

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
     - None. The detector cannot tell estimate noise from a change of the
       channel, and a larger fraction lets changes through that exceed the
       bound. The limit is listed as a weakness (Reuse with noisy
       estimates).
     - None, a weakness in the known issues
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
       sampling, would catch it and are not in the design. Listed as a
       weakness (Changes between the sampled tones).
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
     - State in the interface chapter the estimate amplitude below which
       every reuse packet trips, about 460 LSB RMS at 40 dB and ten times
       less for every 20 dB less SNR.
     - Detector unit cases ``rounding_rms_*`` (``unit_track``)
   * - 7.5
     - 8 x 4 build, an RU of one stream at 25 dB, and estimates whose unused
       columns 1 to 3 carry independent values of RMS 8 LSB, 54 dB below
       column 0. The equalizer never reads those columns, but they enter R
       at 1.05 times the limit, and the unchanged channel trips.
     - medium
     - None. Masking the tap with the RU's streams would avoid it and is
       not in the design. Listed as a weakness (Unused stream columns in
       the residual).
     - None, a weakness in the known issues
   * - 7.6
     - The detector chapter said that zero noise on every taking-part chain
       gives Q = 0. The verdict takes the effective variances, which are
       never below NOISE_FLOOR, so Q is never zero.
     - low
     - State that zero noise registers give the floor, so that the limit is
       S N_c 2^-45 (row 7.4).
     - Detector unit cases ``silent_*`` (``unit_track``)
   * - 7.7
     - The limit then took N_c times the smallest variance in place of the
       sum. 8 x 4, 16 tones of 16-QAM, chains 0 to 6 at 25 dB and chain 7
       at -5 dB, two packets through one channel, each chain's estimate
       carrying independent noise 36 dB below that chain's own noise. R is
       22 to 38 times the limit, because the noisy chain's estimate error
       is measured against the quiet chains' noise, so the unchanged
       channel trips and is erased. With chain 7 at 25 dB, R is 0.26 of
       the limit.
     - high
     - None. Whitening each chain's estimates with its scale before the
       sums would measure every chain against its own noise (and cover row
       7.2 too) and is not in the design. Listed as a weakness (Reuse with
       noisy estimates).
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
     - Keep the limit at the noise term, without K. Counting R as noise in
       the derate was tried and leaves 16 to 22 LLRs over, and 22 to 34 for
       a pure phase turn.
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
     - State in the ILL_DERATE row that values above 0xE0 can leave the
       LLRs of a collinear pair up to 1 LSB over the bound.
     - None
   * - 7.10
     - The IDLE row of STATUS says that a discarded build runs until the
       weight store has taken its last weight word. The weight store drops
       the words of a discarded build up to its end of job, and a discarded
       long-delay build stops reading tones, so no last word is taken.
     - low
     - Say that a build runs until its end of job reaches the weight store.
     - None
