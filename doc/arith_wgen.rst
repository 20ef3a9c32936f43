Weight generation arithmetic
============================

``lgm_wgen`` turns the inverse R of the loaded Gram matrix and the normalized
channel of the same tone into the weight word that ``lgm_wbuf`` stores. For
every tone it forms ``G = 2^(-e_t) R Hn^H`` (32 complex weights, four products
each), quantizes G to 14-bit mantissas with one exponent for the tone and a
row shift for each stream, and derives each
stream's MSE, SINR and unbiasing gain. It takes one tone per clock and never
stalls.

Every step below is an exact integer operation, so a model that follows this
page reproduces every field of the weight word. ``rnd(x, k)`` is
``(x + 2^(k-1)) >>> k``, ``>>>`` is an arithmetic right shift (floor), and
``lgm_recip`` is the reciprocal defined in :doc:`arith_common` with IW = OW =
16 and SEEDW = 10.

Inputs
------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Source
     - Value
   * - R entries ``Rm``
     - ``inv_wgen_r_i.diag``, ``.off``, 24-bit signed
     - ``Rm / 2^23 * 2^eR``
   * - R exponent ``eR``
     - ``inv_wgen_r_i.exponent``
     - signed 8-bit
   * - Normalized channel ``h[r][l]``
     - ``gram_wgen_q_i.h`` entry ``4r + l``, 16-bit signed I and Q
     - ``h / 2^15``
   * - Tone exponent ``e_t``
     - ``gram_wgen_q_i.tone_exp``
     - signed 6-bit
   * - Loading ``Lm``, ``eL``
     - ``gram_wgen_q_i.load``, 24-bit unsigned mantissa
     - ``Lm * 2^(eL - 23)``
   * - SINR clamps
     - ``sinr_min``, ``sinr_max`` of ``seq_all_ctx_cfg_i[hdr.ctx]``
     - 12-bit float codes

R is Hermitian. ``diag[k]`` is bits ``24k +: 24`` of the ``diag`` field,
``Rm[k][k] = (diag[k], 0)``, and for ``k < l`` the entry
``Rm[k][l]`` is ``off[j]`` with j = 0 to 5 for (0,1), (0,2), (0,3), (1,2),
(1,3), (2,3). Below the diagonal ``Rm[l][k] = conj(Rm[k][l])``, where the
negated imaginary part is clipped to ``2^23 - 1`` when it is ``-2^23``. The
clip pulses ``events.sat[UnitWgen]`` when it lands in the row of an active
stream of a tone that is not blank.

Joining R and Q
---------------

Q leaves ``lgm_gram`` earlier than R leaves ``lgm_inv4``. ``lgm_wgen`` writes
every Q slot into a ring of ``QDelay`` entries held in ``lgm_ram_1r1w`` and
reads the entry written ``QDelay`` cycles earlier, with

``QDelay = GramLatency - GramQLatency + InvLatency``

which is 72 cycles with the current stage counts (16, 6 and 62). The value is
checked at elaboration against the 256-entry budget. A valid R slot joins the
delayed Q slot when that slot is valid and has the same ``hdr.tone``,
``hdr.tag`` and ``hdr.dummy``. The header of R is the one that is forwarded.

Blank tones
-----------

Let ``na = min(hdr.nstreams, NUM_STREAMS)``. A tone is blank when it is a
dummy slot, when ``invalid`` is set in R, when the join fails or when
``na = 0``. A blank tone has every weight, SINR and gain at zero and exponent
0. A failed join also merges ``ReasonInvInvalid`` into the reason and pulses
``events.sat[UnitWgen]``.

Weights
-------

1. Masking. Rows ``k >= na`` of Rm are zero. ``h[r][l]`` is zero for
   ``r >= NUM_CHAINS`` and for ``l >= na``.
2. Products. For stream k and chain r, exactly in 43 bits:

   .. code-block:: text

      G_re[k][r] = sum over l of ( Re Rm[k][l] * Re h[r][l] + Im Rm[k][l] * Im h[r][l] )
      G_im[k][r] = sum over l of ( Im Rm[k][l] * Re h[r][l] - Re Rm[k][l] * Im h[r][l] )

   The weight in the units of the whitened sample is
   ``G * 2^(eR - e_t - 38)``.
3. Zero set. When all 64 parts are zero, every mantissa, the exponent and
   every row shift are zero.
4. Scale. ``c`` is the smallest number of redundant sign bits of the 64
   parts in 43 bits, and ``c_k`` the smallest of the 16 parts of stream k
   (43 for a stream whose parts are all zero). The stream's row shift is
   ``delta_k = min(c_k - c, 9)`` and its scale ``k_k = 29 - c - delta_k``,
   so that the largest part of every stream has 14 significant bits after
   the shift unless its row lies more than 9 bits below the tone's largest
   part.
5. Mantissas. For ``k_k > 0``, ``w = min(rnd(x, k_k), 8191)``, except that a
   part with ``x < -4096 * 2^k_k`` whose rounded value is -4096 takes -4097.
   For ``k_k <= 0``, ``w = x << -k_k``, which is exact.
6. Exponent. ``E = eR - e_t + 4 - c``, clipped to -128 to 127. A clip pulses
   ``events.sat[UnitWgen]``.

The weight of stream k and chain r is ``w * 2^(E - 13 - delta_k)``. The
tone keeps one exponent E, and the row shift of each stream is carried by
its gain field (MSE, SINR and gain, step 11), which the equalizer applies to
the stream's sum. The largest mantissa of a stream with ``delta_k < 9`` lies
in 4096 to 8191 or -8192 to -4097, so at least one part of that stream has
bit 12 different from bit 13. This is the bit rule of the block-floating
format for 14-bit mantissas with 1/2 <= max|entry| < 1, kept for each
stream.

Beside a near-collinear pair of columns, the pair's weights are far larger
than those of the other streams. Under one shift for the whole tone those
streams would keep only a few bits, and at SINRs near 40 dB the error of
their symbols moves an LLR near a decision boundary by several LSB. The
row shift keeps 14 bits in every stream whose row lies within 9 bits of the
largest.

The two limits in step 5 keep the largest part from leaving that rule as it
is rounded. The limit at 8191 catches a positive carry to 8192. The second
limit catches a negative part just below -1/2, which would round to exactly
-1/2 (-4096, bit 12 equal to the sign) and leave the set one bit short of the
rule. Both limits move the part by less than one LSB, are part of the rounding
and are not reported.

MSE, SINR and gain
------------------

The MSE of stream k is ``s * R_kk`` in normalized units. Each stream
``k < na`` of a tone that is not blank follows the steps below.

1. Zero MSE. When ``diag[k] <= 0`` or ``Lm = 0``, the MSE is taken as zero.
2. Mantissas. ``ld`` is the number of leading zeros of ``diag[k]`` in 24 bits
   and ``d24 = diag[k] << ld``. ``lq`` is the number of leading zeros of
   ``Lm`` in 24 bits and ``l24 = Lm << lq``. Both lie in ``[2^23, 2^24)``.
3. Product. ``p = l24 * d24`` and ``X = eL + eR - lq - ld``. The MSE is
   ``p * 2^(X - 46)``, with p in ``[2^46, 2^48)``.
4. MSE as a float. When bit 47 of p is set, ``mm = p >> 32`` and
   ``em = X + 2``. Otherwise ``mm = p >> 31`` and ``em = X + 1``. The MSE is
   ``mm / 2^16 * 2^em``.
5. Range. The MSE is at least one when ``X >= 0``, or when ``X = -1`` and bit
   47 of p is set. The stream then has SINR code 0 before the clamp and the
   saturated c code 4095, and the gain pulses ``events.sat[UnitWgen]``.
6. One minus MSE, 40 fraction bits. ``u = 2^40 - (p >> (6 - X))``, a shift of
   48 or more giving 0, and ``u = 2^40`` for a zero MSE. ``lu`` is the number
   of leading zeros of u in 41 bits, ``u16 = (u << lu) >> 25`` and
   ``eu = 1 - lu``, so that ``1 - MSE = u16 / 2^16 * 2^eu``. The subtraction
   is done on the full product, so ``1 - MSE`` keeps its relative precision
   for a stream whose MSE is close to one.
7. Reciprocals. ``rm = lgm_recip(mm)`` and ``ru = lgm_recip(u16)``, so that
   ``1/MSE = rm / 2^15 * 2^(-em)`` and ``1/(1 - MSE) = ru / 2^15 * 2^(-eu)``.
8. SINR. ``ps = u16 * rm``, the product of ``1 - MSE`` and ``1/MSE``. When
   bit 31 of ps is set, ``e = eu - em + 11`` and ``f = ps[30:24]``. Otherwise
   ``e = eu - em + 10`` and ``f = ps[29:23]``. The code is ``e * 128 + f``,
   0 when ``e <= 0`` and 4095 when ``e >= 32``. A zero MSE gives code 4095.
9. Clamp. The code is raised to ``sinr_min`` and then lowered to
   ``sinr_max``, compared as unsigned integers (the 12-bit float codes are
   ordered like their values). When ``det_floored`` is set in R, the code is
   ``sinr_min`` instead, so that the determinant floor can never raise a
   SINR.
10. Gain. The unbiasing gain ``1 / (1 - MSE)`` is carried as
    ``c = MSE / (1 - MSE)``, and the equalizer applies ``1 + c``.
    ``mt = mm >> 6`` and ``rt = max(ru, 2^15) >> 6`` keep 10 bits each, and
    ``pc = mt * rt`` lies in ``[2^18, 2^20)``. When bit 19 of pc is set,
    ``e = em - eu + 17`` and ``f = pc[18:12]``. Otherwise
    ``e = em - eu + 16`` and ``f = pc[17:11]``. The c code is
    ``e * 128 + f``, with value ``(1 + f/128) * 2^(e - 17)``. It is 128
    (c = 2^-16) when ``e <= 0`` or the MSE is zero, and 4095 with a
    saturation event when ``e >= 32``.
11. Gain field. ``gain[k] = delta_k * 4096 + c code``.

Streams ``k >= na`` have SINR and gain field zero, and an active stream never
has a c code of zero. The truncations above keep the SINR within about
0.04 dB of ``1/MSE - 1``, and c below its value by less than 2^-6 of it, so
the gain ``1 + c`` that the equalizer applies lies below ``1 / (1 - MSE)``
by less than 2^-6 / SINR + 2^-16 of it.

Weight word
-----------

.. list-table::
   :header-rows: 1

   * - ``wword_t`` field
     - Content
   * - ``valid``
     - 1
   * - ``det_floored``, ``ill_cond``
     - copied from R (0 for a blank tone)
   * - ``reason``
     - ``hdr.reason``, merged with ``ReasonInvInvalid`` after a failed join
   * - ``exponent``
     - E
   * - ``gain[k]``
     - gain field of stream k (``gain_t``) at bits ``16k +: 16``: the row
       shift ``delta_k`` in bits 15 to 12 and the c code in bits 11 to 0
   * - ``sinr[k]``
     - 12-bit SINR code of stream k at bits ``12k +: 12``
   * - ``w[8k + r]``
     - mantissas of stream k, chain r
   * - ``pad``
     - 0, one bit

The word is written to bank ``hdr.bank`` at address ``hdr.tone``, with
``hdr.eoj``, ``hdr.dummy`` and the packet tag ``hdr.tag`` on the side
ports. A dummy slot is presented like a tone, and ``lgm_wbuf`` does not
write it. ``lgm_wbuf`` writes a word, or ends a job, only when its tag is
the one that the bank was claimed with, and drops the writes of a
discarded build that reach a bank after another packet has claimed it.

Structure
---------

Only the streams and chains of the build are built. ``lgm_wgen`` holds one
stream pipe (``lgm_wgen_stream``) for each of the ``NUM_STREAMS`` streams and
two weight lanes (``lgm_wgen_lane``, one for the real part and one for the
imaginary part) for each pair of a built stream and a built chain, and each
lane multiplies only the ``NUM_STREAMS`` columns of R that meet a channel
entry. The tone's scale and the row shift of every stream are found in
``lgm_wgen_weights``. Each stream pipe returns the stream's SINR code and c
code, and ``lgm_wgen`` places the row shift beside the c code in the stream's
gain field. In the weight word, the weights, SINRs and gains of the streams and
chains that are not built are tied to zero, which is the value the masking
above gives them.

Latency
-------

``wgen_wbuf_wr_valid_o`` follows ``inv_wgen_valid_i`` by exactly
``WgenLatency`` = 12 cycles, one slot per clock. ``WgenLatency`` and
``QDelay`` are in ``lgm_wgen_pkg``. The sums of step 2 are formed on the upper
and lower 12 bits of the R parts apart and merged exactly in a stage of their
own, so that no add in them is wider than 32 bits. The scale of step 4 is found
over two stages. The first merges the sign differences of eight parts at a
time, two groups to a stream, and the second counts the redundant sign bits of
the tone and of each stream and registers each stream's row shift and scale.
The row shift of each stream is held beside the weights until the write. The
c exponent of step 10 and its range tests are registered a stage before the
write for both positions of the leading bit of pc, because pc can only be
formed from ``ru`` in the last stage. That stage holds the 10 x 10 product, a
select on its top bit and the masking of the word. The top ten bits of ``ru``
are taken as they are, because ``lgm_recip`` never returns less than 2^15 for
an input with its MSB set. In the SINR and gain path the
48-bit MSE product is merged from its two halves over two stages (18 bits
each), and one minus the MSE is formed over two stages (21 and 20 bits, the
borrow carried between them), so the weights wait two stages for it. The SINR
clamps of the tone's context are read from ``seq_all_ctx_cfg_i`` one cycle
before the write and held in a register, so that the context select is not
in series with the two clamp compares. The clamps of a context must therefore be stable from that cycle
until the write.
``events.sat[UnitWgen]`` pulses in the cycle of the write of the tone that
caused it, and a Q slot that reaches the join without R pulses
it at the same point. A soft reset clears the Q line and every slot in flight,
so no word is written for them.
