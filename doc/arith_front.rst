Preprocessing front end
=======================

The front end turns the channel-estimate stream into the Gram blocks that
``lgm_inv4`` inverts and the normalized channel that ``lgm_wgen`` multiplies.
``lgm_ingest`` frames the stream into jobs, masks dead chains, whitens every
chain to a common noise level and normalizes each tone to one block-floating
exponent. ``lgm_gram`` forms the loaded Gram matrix of the tone, splits it into
2x2 blocks and normalizes each block. Both units take one tone per clock and
never stall.

This page gives the exact integer algorithm. A bit-accurate model that follows
it reproduces every output field of both units.

Number formats
--------------

Integers are two's complement unless the table says unsigned. ``>>>`` is an
arithmetic right shift (floor). Rounding is round half up,
``rnd(x, k) = (x + 2^(k-1)) >>> k`` for ``k > 0`` and ``rnd(x, 0) = x``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Value
   * - Raw H entry ``h``
     - 16
     - ``h / 2^15``
   * - Noise variance ``(m, e)``
     - 8 + 4, unsigned
     - ``m * 2^(-8-2e)``
   * - Linear noise ``lin(m, e) = m << (30 - 2e)``
     - 38, unsigned
     - ``lin / 2^38``
   * - Whitening scale ``scale_r``
     - 16, unsigned
     - ``scale / 2^15`` (one is 32768)
   * - Normalized H entry ``hn``
     - 16
     - ``hn / 2^15 * 2^e_t``
   * - Tone exponent ``e_t``
     - 6
     - power of two of the tone
   * - Gram entry ``G``, ``P``, ``P0`` before rounding
     - 43
     - ``x / 2^30`` in normalized Gram units
   * - Loading ``s_t``, ``s_used``, ``LOAD_FLOOR``
     - 42, 42, 32, unsigned
     - ``x / 2^30`` in normalized Gram units
   * - Block mantissa (A, B, D)
     - 24
     - ``x / 2^23 * 2^E``
   * - Condition block mantissa (P0)
     - 16
     - ``x / 2^15 * 2^E0``
   * - ``ufloat24_t`` loading
     - 24 + 8
     - ``mantissa * 2^(exponent - 23)``

A packed array field whose element width is W (for example ``hword_t.h``,
``cond_gram_t.off`` and the tag scale port) holds element j at bits
``[W*j +: W]`` of the field.

The normalized Gram units are those of ``Hn^H Hn`` where ``Hn`` holds the
values ``hn / 2^15``. The Gram matrix in the squared units of the whitened raw
H is the normalized one times ``2^(2 e_t)``. Every block exponent that
``lgm_gram`` sends is in normalized units and does not include the tone
exponent. ``lgm_wgen`` applies the tone exponent once, so that the weight in
raw units is ``G_real = 2^(-e_t) * P^-1 * Hn^H``.

Channel-estimate jobs
---------------------

The estimate TUSER carries the tone index in bits [11:0] and the packet tag in
bits [15:12]. A beat is consumed when ``s_axis_chest_tvalid`` and
``s_axis_chest_tready`` are both high.

Job start and tag rule
~~~~~~~~~~~~~~~~~~~~~~

While no job is open, ingest looks at the beat presented on the stream and at
the job presented by ``lgm_seq``. The beat is not consumed in this state.

.. list-table::
   :header-rows: 1

   * - Condition (beat valid)
     - Action
   * - no job presented
     - hold the beat
   * - beat tag equals the job tag
     - take the job, run the setup, then open it
   * - beat tag is in ``later_tags``
     - take the job and close it at once (closed by tag, watermark 0)
   * - other tag, ``desc_pending`` high
     - hold the beat
   * - other tag, ``desc_pending`` low
     - consume and drop the beat, pulse ``chest_dropped``

``lgm_seq`` raises ``desc_pending`` when the presented beat carries the tag of
the descriptor waiting on ``s_axis_desc`` or of the one in validation. It
adds the waiting descriptor's tag to ``later_tags`` unless a packet whose
estimates are still open has that tag, so such a beat closes the jobs ahead
of it like a later packet's beat and is then held.

Taking a job means that ``ingest_seq_job_ready_o`` is high in the cycle in
which ``seq_ingest_job_valid_i`` is high. Beats of the job are accepted from
``IngestSetupLatency`` cycles after that handshake on. A job closed at once
pulses ``done`` in the cycle after the handshake and sends its dummy
end-of-job slots. A ``RoleCompute`` job is not taken while a background build
runs, and its beat is held.

``s_axis_chest_tready`` and ``ingest_seq_job_ready_o`` are decoded in the same
cycle from the beat's TVALID and TUSER, the presented job, ``later_tags`` and
``desc_pending``, so the sequencer must drive those from flops and input
ports, never from an output of ingest. The ``done``
pulse of one job can fall in the same cycle as the handshake of the next.

``lgm_seq`` also sees TVALID and the tag of the presented beat. A packet with
a descriptor error whose job has not been presented yet is never handed to
ingest when that beat carries the tag of a later packet, because the beat has
already closed its estimates. The sequencer records the end in the next cycle,
as a drop job closed at once would report it, so a run of such packets closes
at one packet per cycle.

While a job is open, a beat is one of three kinds. A beat with the open job's
tag belongs to the job. A successor beat has the tag of the job now presented
by ``lgm_seq`` (because the open job has already been taken, the presented job
is a later one) or a tag in ``later_tags``. Every other beat is held while
``desc_pending`` is high and otherwise consumed, dropped and counted in
``chest_dropped``. A successor beat closes the open job without being consumed
(closed by tag), and ingest returns to the state without an open job in the
next cycle, where the same beat is checked again.

Tone positions and index checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Beats of an open job are numbered by position p = 0, 1, 2 and so on, in order
of consumption. A beat at position ``p < tone_count`` is tone p, whatever its
TUSER index, and its header carries ``tone = p``. Its index i is checked
against p:

* ``i == p``: the tone has no framing reason.
* ``i != p`` and ``i < tone_count``: the tone gets ``ReasonEstIndex`` and the
  job's order error is set.
* ``i >= tone_count``: the tone gets ``ReasonEstIndex`` and the job's range
  error is set.

The beat's own H is used for tone p in every case. Because positions never
resynchronize to the index, a skipped index (indices 0, 1, 3, 4, ...) gives
``ReasonEstIndex`` to every tone from the skip on, and TLAST then arrives one
position early. A repeated index (0, 1, 1, 2, ...) gives ``ReasonEstIndex`` to
every tone from the repeat on, and the beat that carries TLAST becomes an
extra beat. A single corrupted index (0, 1, 7, 3, ...) marks only its own
tone.

In a build with ``MAX_TONES`` below the job's tone count,
``min(tone_count, MAX_TONES)`` takes the place of ``tone_count`` in the
position rules of this page, while the index checks keep comparing with
``tone_count``.

A beat at position ``p >= tone_count`` is an extra beat. It is consumed and
dropped, and sets the job's extra-beats flag. Extra beats are not counted as
dropped beats.

End of job
~~~~~~~~~~

The end-of-job mark (``hdr.eoj``) goes on the tone at position
``tone_count - 1``, or on an earlier tone that carries TLAST. The job's framing
ends as follows.

.. list-table::
   :header-rows: 1

   * - Event
     - Status
     - End-of-job slot
   * - TLAST at position ``tone_count - 1``
     - no error
     - on that tone
   * - TLAST at position ``p < tone_count - 1``
     - ``early_last``, watermark p + 1
     - on that tone
   * - TLAST on an extra beat
     - ``extra_beats``
     - already sent on tone ``tone_count - 1``
   * - successor beat, all tones received
     - ``closed_by_tag``
     - already sent on tone ``tone_count - 1``
   * - successor beat before tone ``tone_count - 1``
     - ``closed_by_tag``, watermark p
     - dummy slot

``ingest_seq_done_o`` pulses for one cycle when the framing ends, in the cycle
after the TLAST beat is consumed or the successor beat is seen.
``ingest_seq_status_o`` is valid with it. The watermark is the number
of tone positions consumed, at most ``tone_count``. The order, range and
extra-beats flags collect over the whole job.

In the same cycle as ``done``, every status flag that is set pulses its own
malformed bit: ``MalChestOrder`` (order error), ``MalChestRange`` (range
error), ``MalChestEarly`` (early TLAST), ``MalChestExtra`` (extra beats) and
``MalChestNoLast`` (closed by tag). A ``RoleDrop`` job pulses no malformed bit,
because its descriptor has already been counted.

A dummy slot has ``hdr.dummy = 1`` and ``hdr.eoj = 1``, ``tone`` equal to the
position at which the job closed (0 for a job closed at once), zero H, zero
tone exponent and zero loading. On the track tap it also carries zero
``noise_eff``.

Outputs by role
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Role
     - Gram
     - Track tap
     - Bank write
     - Tag write
   * - ``RoleCompute``
     - every tone and dummy slot
     - every tone and dummy slot
     - none
     - yes
   * - ``RoleStoreH``
     - none
     - every tone and dummy slot
     - every tone and dummy slot
     - yes
   * - ``RoleDetect``
     - none
     - every tone and dummy slot
     - none
     - no
   * - ``RoleDrop``
     - none
     - none
     - none
     - no

Extra beats and dropped beats go nowhere. A dummy slot of a ``RoleStoreH``
job raises ``ingest_wbuf_wr_eoj_o`` with ``ingest_wbuf_wr_valid_o`` low, so
``lgm_wbuf`` closes the bank without a write.

Masking
-------

Chain r is active when bit r of the job's chain mask is set and
``r < NUM_CHAINS``. Every entry of an inactive chain, and every entry of a
stream ``s >= NUM_STREAMS``, is replaced by zero as the beat is consumed. The
track tap carries this masked raw H one cycle later, after the RU lookup, with
every entry of a stream at or above the tone's RU stream count also zero (every
stream of a tone that falls in no RU, and of a dummy slot). The lookup runs for
every role that feeds the tap, ``RoleDetect`` included.

Noise whitening
---------------

The whitening constants of a job are computed once, in the setup that follows
the job handshake, from the job's eight noise variances and the context's
``noise_floor`` register (``seq_all_ctx_cfg_i[ctx]``).

1. If the floor mantissa is zero, the floor is taken as ``(m, e) = (1, 15)``.
2. For each active chain, the effective variance ``eff_r`` is the descriptor's
   ``(m_r, e_r)`` when ``lin(m_r, e_r) >= lin(floor)``, and the floor's
   encoding otherwise. A zero variance is therefore raised to the floor.
3. The reference ``ref`` is the effective variance of the lowest-numbered
   active chain whose ``lin(eff_r)`` is the minimum. ``s_ref = lin(ref)``.
   With no active chain, ``ref`` is the floor.
4. The scale of each active chain is

   * ``scale_r = 32768`` when ``lin(eff_r) == s_ref``, otherwise
   * ``scale_r = min(32768, rnd(SQ[m_ref] * RS[m_eff_r], 12 + e_ref - e_eff_r))``.

   Inactive chains have ``scale_r = 0`` and ``eff_r = (0, 0)``.

Because ``s_ref <= lin(eff_r)`` and mantissas are below 256, the shift
``12 + e_ref - e_eff_r`` lies in 9 to 27 and the product never overflows.

The two 256-entry constant tables are

* ``SQ[m] = round(sqrt(m) * 2^12)``, 16 bits, ``SQ[0] = 0``
* ``RS[m] = round(2^15 / sqrt(m))``, 16 bits, ``RS[0] = 0``

with exact rounding to the nearest integer (no value lies halfway). The
generator ``rtl/ingest/gen_scale_rom.py`` writes them into
``rtl/ingest/lgm_ingest_scale_rom.sv``. ``RS[0]`` is never used, since an
effective mantissa is at least one.

For ``RoleCompute`` and ``RoleStoreH`` jobs, ingest pulses
``ingest_wbuf_tag_valid_o`` at the end of the setup with the job's bank, the
eight scales and the eight effective variances. The track tap carries the same
effective variances on every slot of the job, for every role.

Tone normalization
------------------

A tone at position p is processed in this order.

1. Whitening: ``hw[r][s] = rnd(h[r][s] * scale_r, 15)`` on the masked entries,
   for the I and the Q part alike. Because ``scale_r <= 32768`` the result fits
   in 16 bits and cannot saturate.
2. RU lookup: ``lgm_ru_lookup`` searches the first ``NUM_RUS`` entries of the
   job's RU table for tone p and takes the first valid entry whose range holds
   it. On a hit, ``nstreams = min(streams_m1 + 1, NUM_STREAMS)``. Without a hit,
   ``nstreams = 0`` and the tone gets ``ReasonNoRu``. The tone reason is
   ``reason_merge(index reason, RU reason)``.
3. Stream mask: entries of streams ``s >= nstreams`` are set to zero, so the
   unused columns do not set the tone exponent.
4. Normalization: the 64 real values of the tone are normalized to the
   block-floating rule with 16-bit mantissas. A left shift by n >= 0 gives
   ``e_t = -n``. One arithmetic right shift (floor) gives ``e_t = 1``. An
   all-zero tone keeps ``hn = 0`` and ``e_t = 0``. A nonzero tone always ends
   with ``e_t`` in -14 to 1.

The tone's loading in normalized Gram units is ``s_ref * 2^(-2 e_t)``, because
a whitened entry is ``hn * 2^e_t``. ``lgm_gram`` evaluates it from ``s_ref``
and ``e_t``, which travel in ``ingest_gram_t``.

Bank word in long-delay mode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``RoleStoreH`` tone is written at address p of the job's bank as an
``hword_t``: ``valid = 1``, ``tone_exp = e_t``, ``nstreams`` and ``reason`` of
the tone, zero padding, and in ``h`` element ``2(4r + s)`` the I part and
element ``2(4r + s) + 1`` the Q part of ``hn[r][s]``, each as the low 15 bits
of the 16-bit mantissa. The rule guarantees that bit 15 of every normalized
mantissa equals bit 14, so the 15 bits are lossless and are sign-extended on
read.

Background build
----------------

A background job reads the words of its bank back, one tone every
``interval`` cycles (values below 2 count as 2), tones 0 to
``tone_count - 1`` in order, and sends each one to ``lgm_gram`` without new
whitening. The tone header carries ``bg = 1``, ``ctx = BgCtx``, the job's
bank and tag, the stored ``nstreams`` and ``reason``, and ``eoj`` on tone
``tone_count - 1``. A word read with ``valid = 0`` gives a tone with zero H,
``e_t = 0`` and ``reason_merge(stored reason, ReasonEstMissing)``.

The loading reference of the build is ``s_ref = min lin(noise_eff_r)`` over
the chains active in the bank tag (``wbuf_ingest_tag_i[bank]``), taken in the
four cycles that follow the handshake. With no active chain it is 1. The first
read is issued 5 cycles after the handshake.

The bank is one single-port RAM and ``lgm_wgen`` writes the results in place.
Ingest therefore never issues a read in cycle c when it issued a read in
cycle ``c - WRITE_LATENCY``, where the parameter ``WRITE_LATENCY`` is the
number of cycles from a read request to the write of the same tone by
``lgm_wgen``. Such a read moves to cycle c + 1, which is always free because
reads are at least two cycles apart. The integrator sets

``WRITE_LATENCY = IngestBgLatency + GramLatency + InvLatency + WgenLatency``

where the last two are the cycles from ``gram_inv_valid_o`` to
``inv_wgen_valid_o`` and from there to ``wgen_wbuf_wr_valid_o``.

``seq_ingest_bg_abort_i`` stops the build if reads remain to be issued. No
further read is issued, the reads in flight are forwarded, and a dummy slot
with ``bg = 1`` and ``eoj = 1`` follows them. After the last read has been
issued an abort has no effect. ``ingest_seq_bg_done_o`` pulses in the cycle in
which the build's end-of-job slot is on ``ingest_gram_valid_o``.

``ingest_seq_bg_ready_o`` is high only while no build runs, no
``RoleCompute`` job is open, in setup or being taken, and no compute tone is in
the ingest pipeline. Jobs of the other roles run beside a build.
``WRITE_LATENCY`` must be at least 2.

Gram matrix
-----------

``lgm_gram`` takes ``hn`` and first sets the entries of streams
``s >= nstreams`` to zero (ingest has already done so, and the mask keeps the
unit correct on its own). With ``a = hn[r][k]`` and ``b = hn[r][l]``, the
unloaded Gram entries are

* ``G_kk = sum_r (a_re^2 + a_im^2)``
* ``G_kl = sum_r conj(a) * b`` for ``k < l``, that is
  ``re = sum_r (a_re b_re + a_im b_im)`` and ``im = sum_r (a_re b_im - a_im b_re)``

summed exactly over all eight chains. ``G_kl`` is the entry in row k and
column l of ``H^H H``.

``lgm_gram`` forms these sums and the loading. The loaded diagonals and the
replacement of unused streams are placed in ``lgm_gram_diag``, and the block
rounding in ``lgm_gram_block``.

Loading
~~~~~~~

With ``sh = 8 + 2 e_t`` and ``L = s_ref`` from ``ingest_gram_t``:

* ``s_t = rnd(L, sh)`` for ``sh >= 0``
* ``s_t = min(L << -sh, 2^42 - 1)`` for ``sh < 0``, with saturation reported
  when the limit is taken

Then ``s_used = max(s_t, LOAD_FLOOR)`` with ``LOAD_FLOOR`` from
``seq_all_ctx_cfg_i[hdr.ctx].load_floor``, and

* ``P_kk = min(G_kk + s_used, 2^42 - 1)``, with saturation reported when the
  limit is taken
* ``P0_kk = G_kk``, so P0 carries no loading and a singular channel gives a
  singular P0
* ``P_kl = P0_kl = G_kl`` for ``k != l``

Unused streams
~~~~~~~~~~~~~~

For ``nstreams`` of 1, 2 or 3, every diagonal ``P_kk`` with
``k >= nstreams`` is replaced by ``max_{j < nstreams} P_jj``, and likewise
``P0_kk`` by the largest active diagonal of P0. The off-diagonals of unused
streams are already zero. With ``nstreams`` of 0 or 4 nothing is replaced.

Block rounding
~~~~~~~~~~~~~~

Each set below is rounded and normalized on its own. For an entry x of the
set, ``sig(x)`` is the smallest b such that x fits in b bits, two's complement.
With W the mantissa width of the set:

1. ``k = max(0, max_x sig(x) - (W - 1))``
2. ``y = rnd(x, k)`` for every entry, which fits in W bits
3. ``y`` is normalized to the block-floating rule with W-bit mantissas, a left
   shift by n >= 0 or one arithmetic right shift (n = -1). An all-zero set has
   ``n = 0``.
4. The mantissas are ``y`` after that shift, and the exponent is
   ``E = k - n - 7`` for W = 24 and ``E0 = k - n - 15`` for W = 16.

An all-zero set therefore has exponent -7 (W = 24) or -15 (W = 16).

.. list-table::
   :header-rows: 1

   * - Output
     - Width
     - Set and layout (0-based stream indices)
   * - ``a`` (``herm2_t``)
     - 24
     - ``d11 = P_00``, ``d22 = P_11``, ``off12 = P_01``
   * - ``b`` (``blk2_t``)
     - 24
     - ``entry[2i + j] = P_i,(2+j)`` for i, j in 0, 1
   * - ``d`` (``herm2_t``)
     - 24
     - ``d11 = P_22``, ``d22 = P_33``, ``off12 = P_23``
   * - ``p0`` (``cond_gram_t``)
     - 16
     - ``d11`` to ``d44`` = ``P0_00`` to ``P0_33``, ``off`` element 2j the real
       and 2j + 1 the imaginary part of pair j in the order (0,1), (0,2),
       (0,3), (1,2), (1,3), (2,3)

Q and loading output
~~~~~~~~~~~~~~~~~~~~

``gram_wgen_q_o`` carries the header, ``tone_exp = e_t``, the masked ``hn``
as ``h`` and ``load``, which is ``s_used`` as a ``ufloat24_t``:

1. ``s_used = 0`` gives mantissa 0 and exponent 0.
2. Otherwise, with q the position of the leading one of ``s_used``, the
   mantissa is ``s_used << (23 - q)`` for ``q <= 23`` and
   ``rnd(s_used, q - 23)`` for ``q > 23``, and the exponent is ``q - 30``.
3. A rounded mantissa of ``2^24`` becomes ``2^23`` with the exponent plus one.

Latency and throughput
----------------------

Both units take one slot per clock. A slot in ``lgm_gram`` produces exactly
one output on each of its two ports, and the two ports keep the input order.
Dummy slots pass through with their header. The constants below are in
``lgm_front_pkg``.

.. list-table::
   :header-rows: 1

   * - Constant
     - Cycles
     - From
     - To
   * - ``IngestSetupLatency``
     - 8
     - job handshake
     - first beat accepted, tag write
   * - ``IngestTapLatency``
     - 2
     - beat consumed
     - ``ingest_track_valid_o``
   * - ``IngestToneLatency``
     - 5
     - beat consumed
     - ``ingest_gram_valid_o``, ``ingest_wbuf_wr_valid_o``
   * - ``IngestBgLatency``
     - 4
     - ``ingest_wbuf_rd_valid_o``
     - ``ingest_gram_valid_o``
   * - ``GramQLatency``
     - 6
     - ``ingest_gram_valid_i``
     - ``gram_wgen_valid_o``
   * - ``GramLatency``
     - 16
     - ``ingest_gram_valid_i``
     - ``gram_inv_valid_o``

A dummy slot created in the cycle a job closes leaves ingest with the same
latency as a tone consumed in that cycle. ``lgm_wgen`` delays Q by
``GramLatency - GramQLatency + InvLatency`` cycles to meet R.

Build size
----------

``NUM_CHAINS`` and ``NUM_STREAMS`` set how much of each unit is built.
``lgm_ingest`` has one whitening lane for every built chain and stream, and its
normalizer takes only the values of those lanes. The whitening setup and the
loading reference of a background build search only the built chains.
``lgm_gram`` has one input lane per built chain. It forms the diagonal of each
built stream and the off-diagonal of each pair whose two streams are both
built, each summed over the built chains, and carries Q only for the built
lanes. Block B is formed only when ``NUM_STREAMS`` is 3 or 4.

Outputs outside the built lanes are driven to zero in their own format. These
are the entries of H in ``ingest_gram_t``, Q, the bank word and the track tap,
and the scale and effective variance of a chain that is not built. The Gram
sums of a stream that is not built are zero, so its diagonal is ``s_used``
in P and zero in P0 before the unused-stream rule, and block B of a
build with one or two streams is an all-zero set with exponent -7. The rules
of this page give the same values for a zero entry, so every output matches
the full-size datapath and no latency depends on the build. A chain sum over
fewer than eight chains is delayed to the depth of the eight-chain adder tree.

Each chain lane of ``lgm_gram`` sets the entries of streams
``s >= nstreams`` to zero as it registers them in the cycle the tone enters,
so the multipliers are fed from plain registers. A mask applied after the
register would drive every multiplier of the chain, and synthesis by module
buffers such a net in series.

Saturation
----------

``lgm_gram`` pulses ``events.sat[UnitGram]`` when a loading shift or a loaded
diagonal takes its limit, 2 cycles after the tone's ``ingest_gram_valid_i`` for
the loading and 9 cycles after it for a diagonal. Pulses of different tones
that fall in one cycle merge. Nothing else in the two units can
leave its range: the whitening product is at most the input, the Gram sums are
kept at full width, and the block rounding keeps one guard bit before
normalizing. ``lgm_ingest`` never pulses ``events.sat[UnitIngest]``.

Reset
-----

``rst_ni`` and ``soft_reset_i`` clear the open job, the setup, the background
build and every valid flag of the pipelines. While ``soft_reset_i`` is high,
``s_axis_chest_tready``, ``ingest_seq_job_ready_o`` and
``ingest_seq_bg_ready_o`` are low. ``s_axis_chest_tready`` is also held low
while ``rst_ready_ni``, the copy of the last reset synchronizer stage, is
low. Slots in flight when the reset is asserted are lost, and no ``done``
is pulsed for the job that was open.
