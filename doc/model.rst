Reference model
===============

The reference model is a bit-accurate transaction-level model of
Loge-MMSE, written in Python from :doc:`interface`, :doc:`registers` and
the datapath chapters. It takes the register writes, descriptors, channel
estimates and data beats of a test case and returns the LLR beats, the
SINR-summary beats, the equalized symbols and the counters that the block
must produce. It does not model cycles. Its outputs depend only on the
order of the beats within each input stream, so a testbench may drive the
three streams with any gaps and backpressure. A float64 MMSE detector
beside it sets the accuracy bounds.

Organization
------------

The model lives in ``dv/model/``. Each datapath chapter has its own
module, and the transaction layer calls them tone by tone.

========================= ==================================================================
File                      Contents
========================= ==================================================================
``lgm_model.py``          Descriptor intake and validation, packet tags, estimate framing,
                          weight policy, data framing, reason codes, LLR and SINR beats,
                          counters
``arith_front.py``        Whitening scales, tone normalization, RU lookup, Gram blocks
``arith_inv.py``          Block inversion, determinant floor, cancelled pivots of E,
                          condition estimate
``arith_wgen.py``         Weights, SINR and unbiasing gain of the weight word
``arith_track.py``        Detector sampling, sums, verdict, correction and derate
``arith_back.py``         Equalizer, SINR derate, demapper and SINR summary
``arith_common.py``       Reciprocal by table seed and Newton step
``fixed.py``              Rounding, widths, block-floating shift, float formats
``float_ref.py``          Float64 MMSE estimates, SINRs and max-log LLRs
``channels.py``           Seeded Rayleigh channels, condition respreading, noise encoding
``gen_cases.py``          Test-case generator
``gen_random.py``         Random 8 x 4 cases, written at run time from a seed name
``accuracy.py``           Accuracy figures from testbench dumps
``probe_llr.py``          LLRs of a probe case against the float64 MMSE, from testbench
                          dumps or (``--model``) the case's own expected files
``probe_trials.py``       Probe cases regenerated and checked under a trial cancelled-pivot
                          threshold, a wider E^-1, Z, F and R, or a derate of reuse packets
                          that also covers a change of the channel's shape
``probe_collinear.py``    Model draws of packets beside a near-collinear or equal pair of
                          columns, or named probe cases, with every LLR over the float bound
                          listed by stream, flag and float SINR
``probe_sweep.py``        Further draws for ``probe_collinear.py``: copies of a column at 0.9
                          and 0.99, copies with a small independent part, two pairs, three
                          and four near-collinear columns, and pairs inside one 2 x 2 block
``probe_mismatch.py``     Reuse cases (stale, gain and noise steps, one-stream and half-band
                          steps, clean reuse, mixed channels, noisy estimates) run under
                          trial rules that trip or derate on the residual R of the detector
``probe_residual.py``     Rho, its bin, ``d_x``, the largest cell part, the derate and the
                          trips of every reuse packet of the probes, with their LLRs over
                          the bound, and the same for estimation errors of n/4 to n/64 at
                          8 x 4
``probe_sized_reuse.py``  Trips, erasures, residual bins and LLRs over the bound of reuse
                          packets at the small builds, against the same packets computed,
                          for estimation errors, channel changes and stale drifts
``probe_reuse_full.py``   The same at 8 x 4 over RU stream counts, chain masks and unused
                          columns
``probe_sweep_cond.py``   Model draws of ill-conditioned and unequal channels at any input
                          level and LLR_SCALE, kept cases of the packets over the bound,
                          and their expected outputs written again from their stimulus
``widths.py``             Fixed-point width sweep (``make widths``)
``selftest.py``           Checks of the model's own primitives
``inv_corners.py``        Inversion corner cases checked against the flag and SINR targets
``cond_ranges.py``        Range of the condition estimate in every condition bin
========================= ==================================================================

Processing order
~~~~~~~~~~~~~~~~

The transaction layer works through a case in the following order.

1. Every register write of ``apb.txt`` is applied, then every descriptor is
   accepted in order with a snapshot of the thresholds and of its RU table.
   A ``D`` line of ``apb.txt`` (``D <descriptor> <address> <value>``, in hex)
   is a write made after that descriptor is accepted and before the next
   one is presented, and it is applied between the two.
   A ``B`` line (``B <descriptor> <beat> <address> <value>``, in hex) is a
   write made once that descriptor is accepted and its packet's first
   estimate beat (number ``beat``) is taken. That packet is bound before
   the write, and the next descriptor is presented only after it.
   A descriptor is checked for the malformed cases in the order of the
   malformed types, and the first case found is counted. A write that a
   case makes between descriptors is applied after the descriptor it
   follows, and before or after that packet binds, as the case states.
2. The estimate beats are assigned to packets by the tag rule of
   :doc:`interface`. A packet ends at its TLAST or at the first beat with a
   later packet's tag. The block closes the packet when that beat is
   presented, whether or not it is taken then, and because the model sees
   only the order of the beats, both give the same packets. Beats with an
   unknown tag are dropped and counted.
3. Each packet is framed by beat position as in :doc:`arith_front`, and
   every tone below the watermark runs through whitening, normalization,
   the Gram blocks, the block inversion and the weight generation. The
   result is the weight word of the tone.
4. The weight policy binds every packet in order to its own weights or to
   the live bank of its reuse window. A reuse packet's estimates go
   through the detector against the reference tones of that bank, both
   with every stream column at or above the tone's RU stream count set to
   zero as the tap carries them, and a
   trip erases the packet with reason 8 and ends the window. A packet that
   passes carries the verdict's correction and derate to every data tone
   that reads the bank, and every other packet has correction one and
   derate 256. A bank is stale once its table has been written after its
   source packet was accepted. The model counts the writes to each table without wrapping,
   and a packet matches a bank only when the count at its binding equals
   the count at the source packet's acceptance.
5. The data beats are assigned to packets by the same tag rule, and a
   case may also list data stalls (see Data stalls below), after which the
   data timeout closes the packet. Every beat
   gives one output tone with the expected symbol and tone index, its
   merged reason code, the equalized symbols, the LLRs and the SINR-summary
   contribution.

Choices kept in one place
~~~~~~~~~~~~~~~~~~~~~~~~~

Where the specification leaves a point open, the model makes one choice
and keeps it as a named constant or a single branch, so that it can be
flipped when the specification settles.

=============================== ============================================================
Point                           Model choice
=============================== ============================================================
Tag in use                      A tag equal to one of the previous three descriptors
                                (``IN_USE_DEPTH``). A random seed whose testbench holds
                                every descriptor until its tag is free (``tag_reuse``)
                                expects no tag in use. A ``tag_leave`` seed expects it
                                exactly for the descriptors that its case places in the
                                leave cycle (``in_use_planned``, see Tags at the leave
                                cycle)
Detector tone index             The tap of an estimate beat carries its position p, the
                                tone that :doc:`arith_front` assigns, not its TUSER index
Long-delay build                The stored weights equal those of the storing packet's own
                                preprocessing, with that packet's thresholds
=============================== ============================================================

Test cases
----------

``dv/model/gen_cases.py`` writes every case into ``dv/tests/cases/`` in the
shared case format. A case folder is named after its seed, and the seed
name alone fixes the channels, symbols and noise through a CRC-32 of the
name. Channels are i.i.d. Rayleigh with an RMS entry of 2^-3 (2^-4 for
the 8 x 4 cases, to keep the received samples clear of full scale), and
the data samples are H x plus complex Gaussian noise at the descriptor's
variance, divided by the common-phase rotation that the block applies.

The 2 x 2 cases target the build with NUM_CHAINS = 2, NUM_STREAMS = 2 and
NUM_RUS = 1, and the 8 x 4 cases the full build. Every case uses the
recompute policy except the ``*_delay_*``, ``opener_*`` and ``ru_write_*``
cases. The testbench options that some cases set in ``meta.txt`` (a held
LLR sink, send steps for writes between packets, the packet whose recovery
is measured) are described under Case options in the top-level testbench
guide.

====================================== ==============================================================
Case                                   Covers
====================================== ==============================================================
``recompute_back_to_back``             Three 16-tone packets back to back with common-phase rotation
``bits_1_to_4`` to                     Bits per symbol 1 to 12, one RU table per packet
``bits_9_to_12``
``tone_counts_1_2_7_64``,              Tone counts 1, 2, 7, 64 and 256
``tone_count_256``
``random_tready``                      LLR and SINR sinks at 40 % and 30 % ready, 30 % source gaps
``desc_*``                             Every malformed descriptor between two clean packets, the
                                       overlapping RUs on the 8 x 4 build (one RU at 2 x 2)
``desc_tag_in_use``                    A repeated tag while a 256-tone packet is in flight (depends
                                       on timing, see its ``meta.txt``)
``chest_tlast_early``                  Estimate TLAST on tone 9 of 16, then a clean packet
``identical_columns``                  Two equal channel columns
``noise_zero``                         Zero noise variance on both chains
``masked_chain_full_scale``            Chain 1 masked with live samples beside a full-scale chain 0
``whitening_unequal_noise``            Chains 12 dB apart in noise
``chest_index_order``,                 One estimate index out of order, or past the tone count
``chest_index_range``
``chest_extra_beats``                  Three estimate beats after the last tone
``chest_tlast_missing``,               Estimate TLAST missing with all tones sent, or with three
``chest_closed_short``                 tones short, each closed by the next packet's tag
``data_tlast_early``,                  Data TLAST before the last tone, or missing
``data_tlast_missing``
``data_index_error``                   One data beat with the wrong tone index
``unknown_tag_beats``                  An estimate beat and a data beat with a tag of no packet
``chest_ended_tag_beat``,              An estimate beat, or a data beat, with the tag of packet 1 after
``data_ended_tag_beat``                its TLAST, then a clean packet, at 2 x 2 and (``*_8x4``) 8 x 4
``short_delay_static``,                Short- and long-delay windows on a static channel with small
``long_delay_static``                  gain and phase steps
``short_delay_jump``,                  A channel jump at window packet Nw of a short-delay window,
``long_delay_jump``                    which uses its own bank, and inside a long-delay window
``short_delay_phase_flip``             A 180 degree phase step that the correction undoes
``short_delay_gain_step``,             A gain step and a noise rise outside the detector's windows
``short_delay_noise_rise``
``ru_streams_mixed_snr0``,             8 x 4 RUs of 1, 2, 3 and 4 streams and tones without an RU
``ru_streams_mixed_snr40``
``chest_tlast_early_held``,            Estimate TLAST on tone N - 2 of N, then a clean packet whose
``chest_tlast_early_held_8x4``         bank is bound while the LLR sink holds a beat of the first
                                       packet, at 2 x 2 and 8 x 4
``inv_invalid_zero_load``,             Zero LOAD_FLOOR, DET_FLOOR, NOISE_FLOOR and noise variance with
``inv_invalid_zero_load_8x4``          zero and rank-deficient channels, so the inversion is invalid
``cond_equal_basis``,                  Channels whose weak direction is spread evenly over the streams,
``cond_equal_basis_8x4``               at condition numbers 1,000 and 10,000 and the reset PIVOT_LIMIT,
                                       at 2 x 2 and 8 x 4. The 8 x 4 case starts each half of a packet
                                       with four named channels that the earlier largest-diagonal
                                       estimate put near or below 1,000
``equal_columns_high_load_8x4``        LOAD_FLOOR at 0x00080000 with columns 0 and 2 equal on 26 of 32
                                       tones, which must all be flagged, and three channels chosen
                                       against the condition estimate at condition numbers 10, 100.8
                                       and 1,044
``ru_write_in_window``,                An RU table write between a window packet's descriptor and its
``ru_write_in_window_8x4``             first estimate beat, with new streams and bits
``ru_write_same_value``                256 writes of the same value inside a window
``ru_write_other_table``               A write to a table that the window does not use
``sat_full_scale_8x4``                 8 x 4 full-scale samples on every chain over RUs of 1 to 12 bits
                                       on a weak channel, so the equalizer saturates
``sat_gram_loading_one_tone``          One tone of one-LSB entries under a large noise variance, whose
                                       loading and loaded diagonal saturate
``sat_track_gain_drop``                A gain drop to 0.45 inside a gain window opened to 0.1, whose
                                       corrections saturate without a trip
``sat_inv_floor_a_8x4``                Streams 0 and 1 48 dB below streams 2 and 3, so only the
                                       determinant floor of block A saturates
``sinr_summary_low_clamp``             A weak stream whose mean SINR falls below the 12-bit range
``chest_closed_at_once``               A packet closed by the next packet's first beat, whose tones all
                                       read past watermark 0
``*_closed_by_waiting_beat*``          Nine of 16 estimates without TLAST, closed by the next packet's
                                       first beat while that beat waits with TREADY low, because the
                                       held LLR sink keeps the bank of the packet before busy, at 2 x 2
                                       and (``*_8x4``) 8 x 4
``hold_ended_chest_beat_*``,           Estimate, or data, TLAST on tone 2 of 8 of packet 0, whose
``hold_early_data_last_*``             tones 3 to 7 follow with its tag once the fifth descriptor waits
                                       behind four packets in flight, at 1 x 1 (``*_one``) and 8 x 4
``hold_waiting_tag_*``                 Five of 8 estimates, or data tones, of packet 0 without TLAST
                                       and none of packets 1 to 3, then packet 4's first beat once its
                                       descriptor waits behind four packets in flight, at 1 x 1 and
                                       8 x 4
``long_delay_abort_tready``            Two long-delay builds discarded by channel jumps, at LD_INTERVAL
                                       12 under a sink 15 % ready
``long_delay_unclean_store``           Window packet 2 of a long-delay window closed by the next tag
                                       without estimate TLAST, so its bank is not clean and never
                                       built, with CNT_ILL_COND exact at PIVOT_LIMIT 0
``short_delay_handover_held``          A short-delay handover whose new bank is written while the LLR
                                       sink holds a beat of the packet before it
``*_closed_after_samples*``            A 130-tone reuse packet without estimate TLAST, closed by the next
                                       tag after its last sampled tone (126) and before tone 129, whose
                                       detector job is complete and passes, in short delay at 2 x 2 and
                                       long delay at 8 x 4
``slot_reuse_during_build``,           A compute-now packet without data whose weights are still being
``slot_reuse_during_build_8x4``        written when three more packets and a ``SINR_CLAMP`` write follow,
                                       so the next descriptor waits for its context, at 2 x 2 and 8 x 4
``long_delay_nw2_windows``,            Back-to-back long-delay windows of Nw = 2, at LD_INTERVAL 2 with
``long_delay_nw2_windows_8x4``         the LLR sink 25 % ready, so that estimates run ahead of data, and
                                       at 40 on 8 x 4, where every build is late for the next window
``long_delay_nw16_windows``,           Back-to-back long-delay windows of Nw = 16 over 35 packets of 16
``long_delay_nw16_windows_8x4``        tones, at LD_INTERVAL 200 with the sink 30 % ready, and at 0 on
                                       8 x 4, where the build ends early in the window
``long_delay_jump_before_store``,      A channel jump in a long-delay window of Nw = 4 at window packet
``long_delay_jump_at_store_8x4``,      1 before the store, at window packet 2 while it stores, and at
``long_delay_jump_last_packet``        the window's last packet after the build
``long_delay_jump_during_build_8x4``   A channel jump at window packet 9 of Nw = 16 while a build at
                                       LD_INTERVAL 255 runs
``opener_tlast_early_*``               Estimate TLAST on tone 20 of 32 on the packet that would open a
                                       window, in recompute (8 x 4), short delay and long delay (2 x 2
                                       and 8 x 4), with PIVOT_LIMIT 0 so that CNT_ILL_COND shows the
                                       next packet computing its own bank
``long_delay_store_tlast_early``,      Estimate TLAST on tone 63 of 66, the last sampled tone, on window
``long_delay_store_tlast_early_8x4``   packet 2, whose partial bank is released without a build while
                                       the window goes on, with PIVOT_LIMIT 0
``long_delay_store_tlast_early_trip``  Estimate TLAST on tone 20 of 32 on window packet 2, whose detector
                                       job then misses samples and trips
``recover_unclean_window_one``,        Short delay, Nw = 2, noise m = 100 and e = 5. Window packet Nw
``recover_unclean_window_8x4``,        computes the next bank from estimates whose tone 3 carries index
``recover_unclean_window_e2e``         11, and a clean packet follows at once, at 1 chain and 8 x 4
                                       with 16 tones and at 2 x 2 with 4,096 tones. The clean packet's
                                       first estimate beat must be taken within 64 cycles
``recover_index_error_recompute_*``    Three recompute packets of 16 tones back to back, noise m = 100
                                       and e = 5, in which packet 1's tone 3 carries index 11 and
                                       packet 2 follows at once while both banks are held, at 1 x 1
                                       (``*_one``) and 2 x 2. Packet 2's first estimate beat must be
                                       taken within 64 cycles. The ``*_control_*`` cases send the same
                                       packets with a clean packet 1 and print packet 2's delay for
                                       comparison
``recover_desc_error_gap_one``         One recompute packet, three descriptor errors and a clean
                                       packet presented at once, whose descriptor waits behind four
                                       packets in flight, at 1 x 1. Its first estimate beat must be
                                       taken within 64 cycles
``recover_unclean_trip_one``           As ``recover_unclean_window_one``, with a new channel at
                                       window packet Nw, which trips and reads its own unclean bank
                                       while the clean packet follows at once
``recover_four_after_one``,            The window of ``recover_unclean_window_*``, two descriptor
``recover_four_after_e2e``             errors and a clean recompute packet four descriptors after the
                                       packet of the discarded build, at 1 x 1 and at 2 x 2 with
                                       4,096 tones
``reuse_tag_after_discard_one``        Window packet Nw with an unclean build leaves after two data
                                       beats, and the next descriptor repeats its tag in the cycle
                                       after and claims the discarded bank while the discarded writes
                                       still arrive. Its LLRs must match the model
``acc_cond<C>_snr<S>``                 8 x 4 accuracy case per condition bin and SNR point, with
                                       PIVOT_LIMIT set to its reset value (see :doc:`accuracy`)
====================================== ==============================================================

Two more 8 x 4 cases check a trip on the first packet of a short-delay
window (Nw = 2) whose bank was built by window packet Nw of the window
before. ``short_delay_trip_after_handover_6_tones`` and
``short_delay_trip_after_handover_32_tones`` have five packets of 6 or 32
tones with no backpressure, and ``random_mixed_rus_3_packets_35_to_39`` is packets 35
to 39 of a random seed, cut by ``gen_random.py``, with 5-tone packets under
light backpressure.

Random cases
~~~~~~~~~~~~

``dv/model/gen_random.py`` writes full-size cases with many packets from a
seed name of the form ``random_<profile>_<n>``. They are not committed,
because the testbench runner writes them at run time, and the top-level
testbench README lists the profiles. Their data follow the same channel
and noise rules as the cases above, and every packet's noise variances
are the ones its data were drawn with. The generator keeps clear of the
points that depend on timing: a tag is never reused within eight
packets (except in the ``tag_reuse`` and ``tag_leave`` profiles),
descriptor errors come only before a recompute packet, no
estimate index lies past the tone count, no beat carries an unknown tag,
and the SINR sink and RU lengths are bounded so that no summary beat is
dropped. The ``data_stall`` profiles add data stalls past a short
DATA_TIMEOUT (see Data stalls), and they leave out the data faults whose
outcome would then depend on timing: a missing data TLAST, which a
descriptor held back past the timeout would turn into a timeout, and a
stall after a descriptor error.

Tags at the leave cycle
~~~~~~~~~~~~~~~~~~~~~~~

Whether a descriptor finds its tag in use depends on the cycle in which
it is accepted relative to the leave cycle L of the newest packet with
that tag (:doc:`interface`, Packets, tags and order). It is a
descriptor error when accepted in L or earlier and a clean packet from
L + 1. The model has no cycles, so the ``tag_leave`` profiles fix the
side in the case instead. For some descriptors the generator repeats the
tag of one of the three packets before and writes a line to
``tag_leave.txt`` that gives the side (offset 0 for L, 1 for L + 1).
Some descriptors placed in L + 1 are followed at once by one more
descriptor with the same tag, which finds that tag in use (offset 0,
placed at once). The model expects a tag-in-use error for every
descriptor with offset 0 and for no other. The testbench finds L from the ports at run time, places
each listed descriptor on its side of L and fails the run when the
handshake lands on the other side.

The leave cycle is not passed back to the model, and the outcome is not
widened into a range where timing decides. A descriptor error changes
every tone of the packet to reason 3, takes the packet out of its reuse
window and changes the binding of the packets after it, so a range
would have to allow two different LLR streams from that packet on, and
passing L back would need a second model run after the simulation. A
fixed side keeps the comparison exact.

A packet whose tag is repeated has no framing fault that leaves its
estimate or data stream without TLAST, and it has at least two data
beats, because the testbench holds the LLR sink on its second-to-last
beat. The packets with offset 0 never follow, four descriptors later, a
short-delay packet, whose weights may still be written after it has
left and would then hold the descriptor past L. No register is written
between descriptors in these profiles, because a write holds the next
descriptor until it completes.

========= ==============================================================
Field     Content
========= ==============================================================
1         The descriptor, counted from 0 in ``desc.hex``
2         The packet whose tag it repeats
3         0 to place it in the leave cycle, 1 in the cycle after
4         How the testbench places it: 0 once the packet is seen to
          leave, 1 with the LLR sink holding the packet's second-to-last
          beat, 2 as soon as the descriptor before it is taken
5 to 7    The packet's last beat in ``llr_exp.hex``, ``chest.hex`` and
          ``data.hex``, counted from 0
========= ==============================================================

Besides the files of the case format, every case has ``eq_exp.hex``, one
line per output tone with the fields below in hex.

=========== ======= ==================================================================
Field       Digits  Content
=========== ======= ==================================================================
tag         1       Packet tag
symbol      3       Symbol index
tone        3       Tone index
reason      1       Merged reason code
x_hat       32      Unbiased estimate of stream k at bit 32k, I in the low 16 bits, Q12
sinr        12      SINR of stream k at bit 12k, 12-bit SINR format
=========== ======= ==================================================================

``counters_exp.txt`` holds one line per counter, its address and the
expected value in hex. Where timing moves a counter within known bounds,
the line carries a third value, and the counter must lie between the two
values, both included. A counter is left out only where timing leaves its
value open. The testbench reads the counters once the traffic has
drained and neither bank is WRITING, so a background build that outlives
the traffic has ended by then.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Expected value
   * - CNT_PACKETS, CNT_TONES_OUT, CNT_ERASURES, CNT_MALFORMED 0 to 12,
       CNT_CHEST_DROPPED, CNT_DATA_DROPPED, CNT_TRIPS
     - Always predicted. A packet closed by the data timeout widens
       CNT_MALFORMED 12 by one, and CNT_MALFORMED 11 by one when it stops
       inside a symbol (see Data stalls).
   * - CNT_MALFORMED 13
     - One per packet that a data stall closes by the timeout, in the cases
       with data stalls. Left out of the other cases.
   * - CNT_FIFO_STALLS, CNT_LATE_BUILDS
     - Never predicted, because they count stalled cycles and builds that
       finish late.
   * - CNT_SINR_DROPPED
     - Zero in the random cases only, whose SINR sink and RU lengths keep the
       summary queue from filling.
   * - CNT_ILL_COND, CNT_INV_INVALID
     - One per inverted tone with the flag set. A discarded long-delay build
       inverts a prefix of its tones whose length depends on timing, so its
       tones give a range from none of them to all of them. A long-delay
       store from estimates with a framing error is never built and adds
       nothing.
   * - CNT_BANK_READ_INVALID
     - One per data tone whose weight read falls at or past the watermark of
       the bank it reads. A tone with reason 3 or 4, or past the last
       estimate of a packet whose estimates ended early, reads no word and is
       not counted (:doc:`interface`, Weight reads).
   * - CNT_SAT[0]
     - Zero, since ingest never saturates.
   * - CNT_SAT[1]
     - One per tone with a saturated loaded diagonal, plus one per tone with
       a saturated loading. The two pulses of different tones can fall in one
       cycle, so the counter is left out when a loading saturates and more
       than one tone saturates, and also when a discarded build would step it.
   * - CNT_SAT[2]
     - One per inverted tone with a saturated floor of A or E or an exponent
       out of range, once for a tone with several causes. Discarded builds
       give a range as for CNT_ILL_COND.
   * - CNT_SAT[3]
     - One per inverted tone with any saturation, counted like CNT_ILL_COND,
       with the same range.
   * - CNT_SAT[4]
     - One per passing verdict whose correction saturates.
   * - CNT_SAT[5]
     - One per output tone with a saturation, erased tones included. A tone
       that reads no word (see CNT_BANK_READ_INVALID) is equalized on zeros
       and never saturates, and a read past the watermark is equalized with
       an all-zero word.
   * - CNT_SAT[6]
     - One per SINR-summary beat with a clamped mean.

Running the model
-----------------

Run the commands below from the repository root.

.. code-block:: sh

   python3 dv/model/selftest.py
   python3 dv/model/gen_cases.py
   python3 dv/model/gen_cases.py --only acc_ --accuracy-tones 800 --out build/model/cases
   python3 dv/model/accuracy.py --model --cases build/model/cases
   python3 dv/model/accuracy.py --dumps build/tb/dumps

``gen_cases.py`` rewrites only the folders it owns. ``--only`` selects cases
by a part of their name, and ``--accuracy-tones`` sets the channels per
accuracy case: 64 in the committed cases, 800 for the 20,000 channels of
the specification's accuracy target.

``accuracy.py --model`` measures the model's own expected files, and
``accuracy.py --dumps DIR`` measures a testbench run. Both read the cases
under ``dv/tests/cases`` unless ``--cases`` names another folder. The
testbench writes one folder per case under ``DIR``, named like the case,
and the script reads two files from it:

================= ======================================================================
File              Content
================= ======================================================================
``eq_seen.hex``   Every ``eq_demap_t`` entering the demapper: tag, symbol, tone and the
                  packed struct in hex
``llr_seen.hex``  Every LLR beat accepted by the sink, in the format of ``llr_exp.hex``
================= ======================================================================

The script prints, per condition bin and SNR point, the symbol error, the
largest SINR error of each stream, the LLRs over the bound and the flagged
fraction. The float symbols are saturated to the Q12 range before the
comparison, because a weak stream's unbiased estimate can pass 8. The LLR
bound is checked in every bin, and the flagged fraction must be one above
condition number 100. A missing or unparsable file fails the run, and the
script exits with a nonzero status when any bin misses its target.

Data stalls
~~~~~~~~~~~

The data idle timeout depends on cycles, which the model does not see, so
a case that uses it states its stalls in ``data_stall.txt``, one line per
stall with four decimal fields: the data beat (counted from 0 in
``data.hex``), the idle cycles after it, the DATA_TIMEOUT that the beat's
packet copied, and the LLR beat (counted from 0 in ``llr_exp.hex``) that
the timeout closes, or -1. The testbench takes the beat and then presents
no data beat for the idle cycles. Every stall outlasts its packet's
timeout by at least 16 cycles (``STALL_MARGIN``), so the timeout has
expired before the next beat is presented, and the model refuses a stall
that is shorter.

When the packet's timeout is not zero, the model closes the packet on the
stalled beat, as :doc:`registers` gives it for DATA_TIMEOUT. The beat
leaves with TLAST and its own reason, and the beats of the packet that
were never sent leave nothing. A beat with the closed packet's tag that
follows at once is dropped and counted, because the later packet that
may carry the tag is not accepted yet. The timeout counts in
CNT_MALFORMED 13. With the timeout off the packet stays open, and the
next beat of its own tag continues it or the next packet's tag closes it
(CNT_MALFORMED 12).

The specification does not say whether a timed-out packet also counts as
a missing TLAST (type 12), or as an early TLAST (type 11) when it stops
inside a symbol. The model widens each of these counters by one for every
such packet, so that either count passes. A stall is never placed in a
packet with a descriptor error.

The testbench times the closing LLR beat of every stall with a nonzero
timeout. Call the cycle in which the stalled beat is taken T. The beat
must be presented with TLAST after cycle T + DATA_TIMEOUT. It must be
presented in exactly cycle T + DATA_TIMEOUT + 36 when every earlier LLR
beat has been taken by cycle T + DATA_TIMEOUT, an earlier tone of the same
packet is among them, and ``m_axis_llr_tready`` is high in the 36 cycles
after T + DATA_TIMEOUT. These observations at the ports stand for the
conditions of the register description (no earlier tone in the data FIFO,
the packet's tones admitted without waiting, a ready sink).

Limits
------

Flush and soft reset depend on the cycle in which they meet the traffic,
so the model does not cover them and no case uses them. The data idle
timeout is covered only through the stalls that a case lists. The
counters that it leaves out are listed under Test cases.
