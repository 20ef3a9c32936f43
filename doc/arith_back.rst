Equalizer and demapper arithmetic
=================================

The back end turns one admitted data tone per clock into one LLR beat.
``lgm_eq`` reads the tone's weight word, rotates and whitens the received
vector, forms s = G y, applies the tone exponent and the unbiasing gain, and
hands the unbiased symbol estimates to ``lgm_demap``. ``lgm_demap`` computes
max-log LLRs per axis, queues the beat in the output FIFO and accumulates the
per-RU SINR summary. Neither unit ever stalls. Every step below is exact
integer arithmetic, so a model that follows it reproduces the outputs bit for
bit.

Notation
--------

All quantities are integers, and a value called "Qk" is the integer divided
by 2^k.

* rnd(x, k) = floor((x + 2^(k-1)) / 2^k) for k >= 1, which rounds half up.
* shift(x, d) = x * 2^d for d >= 0 and rnd(x, -d) for d < 0.
* sat_W(x) clips x to [-2^(W-1), 2^(W-1) - 1]. Every clip that changes a
  value is a saturation of the unit (``events.sat[UnitEq]`` or
  ``events.sat[UnitDemap]``).
* bitlen(x) for x > 0 is the number of bits of x, so 2^(bitlen(x)-1) <= x <
  2^bitlen(x).
* A complex product is formed exactly, and its real and imaginary parts are
  rounded and clipped separately.

A packed array field with element width W holds element j at bits W*j to
W*j + W - 1 of the field. This applies to ``gain`` and ``sinr`` of the weight
word (stream k) and to ``scale`` of the bank tag (chain r).

Equalizer
---------

Inputs
~~~~~~

=================== ===========================================================
Quantity            Format
=================== ===========================================================
y_r (chain r)       Signed Q15 I and Q (``eq_job_t.y``)
Common phase        cos and sin, signed Q15 (``eq_job_t.phase``, I holds cos)
Correction 1/alpha  Signed Q14 I and Q (``eq_job_t.corr``), 16384 is one
Derate d            Unsigned 9 bits, 0 to 256 (``eq_job_t.derate``), 256 is one
Whitening scale     Unsigned Q15, at most 32768, from the tag of the bank the
                    tone reads (``wbuf_eq_tag_i[bank].scale``)
Chain mask          ``wbuf_eq_tag_i[bank].chain_mask``
Weight w_kr         Signed 14-bit I and Q, element 8k + r of ``wword_t.w``
Word exponent E     Signed 8-bit ``wword_t.exponent``
Gain field          Row shift and c code per stream from the word
SINR                12-bit float per stream from the word
=================== ===========================================================

The weight of stream k and chain r is G_kr = w_kr * 2^(E - 13 - delta_k), in
the units of the rotated and whitened sample v_r below, with delta_k the row
shift of the stream (:doc:`arith_wgen`, Weights). Then s_k = sum over r of
G_kr v_r is the biased estimate of the stream's symbol in units where the
constellation has unit average energy. The row shift is carried in the gain
field beside the c code of the unbiasing gain, and the equalizer applies
both in one scaling.

Steps
~~~~~

1. Rotation factor. The common phase is multiplied by the correction,
   p = (cos + j sin)(corr_re + j corr_im), exact in Q29, and
   rot = sat_18(rnd(p, 14)) is signed Q15 in 18 bits.
2. Rotation. For every chain, p = y_r * rot (Q30) and
   z_r = sat_18(rnd(p, 15)), signed Q15 in 18 bits. A chain outside the
   chain mask has z_r = 0 and reports no saturation. Chains at and above
   ``NUM_CHAINS`` are not built and add nothing to any sum.
3. Whitening. Each part of z_r is multiplied by the chain's scale, and
   v_r = sat_18(rnd(z_r * scale_r, 15)) is signed Q15 in 18 bits.
4. Weight products. Each weight is sign-extended to 15 bits and used as a
   Q14 fraction. This is the one-bit right shift on read that keeps the
   multiplier input within the 1/4 to 1/2 rule, and it loses no bit. Each
   part of p_kr = w_kr * v_r is exact and is clipped to 32 bits, and the
   clipped products of a stream's built chains are summed exactly:
   acc_k = sum over r of sat_32(p_kr), 35 bits, with value
   acc_k * 2^(E - 28 - delta_k).
5. Tone exponent and unbiasing gain. From the gain field, delta = bits 15
   to 12, e_c = bits 11 to 7, f_c = bits 6 to 0 and m_c = 128 + f_c. When
   e_c = 0, x_k = 0. For e_c <= 16, t = 0 and
   M = 2^16 + floor(m_c * 2^(e_c - 8)). For e_c >= 17, t = e_c - 16 and
   M = m_c * 2^8 + 2^(32 - e_c). M lies below 2^17, and M * 2^(t - 16) is
   1 + c, exact for e_c >= 8 and less than 2^-16 below it otherwise. The
   exact product acc_k * M is scaled once,
   x_k = sat_16(shift(acc_k * M, E + t - delta - 32)).

The result x_k is the unbiased symbol estimate of stream k in signed Q12 with
16 bits per part, which spans -8 to just under 8 in units where the
constellation has unit average energy.

Structure
~~~~~~~~~

``lgm_eq`` builds one chain lane for each of the ``NUM_CHAINS`` chains and one
stream lane for each of the ``NUM_STREAMS`` streams. A chain lane delays its
own sample, registers its own whitening scale and does steps 2 and 3. A
stream lane registers its own weights (one per built chain), gain and SINR
from the word and does steps 4 and 5. The job's samples, the tag's scales and
chain mask bits, and the word's weights, gains and SINRs of unbuilt lanes are
never read, and every output field of an unbuilt stream is zero.

Each stream sums the low 16 and the high 16 bits of its clipped products in
two adder trees with one input per built chain, and joins the two sums in
the next stage. A tree for fewer than 8 chains has fewer levels, so its sums
pass through registers that make up the missing levels. The latency is the
same at every build.

Every multiply of steps 1 to 4 takes two stages. The first registers the
exact real products, and the second adds them into the real and imaginary
parts of the complex product, on 33 bits for the rotation factor, 35 bits
for the rotation and 34 bits for the weight products. These sums and the
join of the gain product below are the only adds of the unit wider than 32
bits. Step 1 takes its rounding bit 2^13 into the same add as a third
operand with one bit set, and clips the factor in that stage. The whitening
multiply is real, so its first stage holds the whole 18x17 product. The
rounding and clip of steps 2 and 3 take one stage after their multiply.

A stream lane carries its gain field with the word and forms M, t and delta
from it in the stage that joins the halves of acc_k, so the gain multiply of
step 5 starts from registers. That multiply takes two stages as well. The
first registers the products of M with the unsigned low 17 bits (17x17) and
the signed high 18 bits (18x18, M with a zero sign bit) of acc_k, and the
second joins them into the 52-bit product with one 35-bit add, whose second
operand is the upper 17 bits of the low product. A c code with e_c = 0
gives M = 0 and so x_k = 0 without a saturation. The scaling is then a
single right shift of the product placed 18 bits up, by 49 - E - t + delta
clamped to 0 to 70, which keeps one fraction bit. The clamp changes no
result, because a shift of 0 clips every nonzero product and a shift of 70
leaves 0 or -1. The shifted value is clipped to 18 bits, and the next stage
adds the fraction bit, halves the sum and clips it to 16 bits. A value
clipped to 18 bits always clips again at 16 bits, so the tone still reports
the one saturation of step 5.

The stages below are counted from the cycle in which ``seq_eq_valid_i`` is
high, so stage n is the register that the tone reaches n cycles later.

======= ===================================================================
Stage   Registered result
======= ===================================================================
1       Samples, phase, correction and tone information of the job
2       Real products of the rotation factor
3       Rotation factor rot (step 1)
4       Real products of the rotation, weight read issued
5       Complex products y_r * rot
6       Rotated samples z_r (step 2) and the whitening scales
7       Whitening products z_r * scale_r
8       Whitened samples v_r (step 3), word header, weights, gains, SINRs
9       Real products of the weights, SINR derate products P
10      Complex products p_kr, derated SINR codes
11 - 13 Adder tree levels over the clipped products
14      acc_k, the halves of the trees joined, M, t and delta
15      Partial products of M with both parts of acc_k, clamped shift
16      acc_k * M and the clamped shift
17      floor(acc_k * M * 2^(E + t - delta - 31)) clipped to 18 bits
18      x_k rounded half up and clipped to 16 bits
19      x_k (step 5) after zeroing, driven on ``eq_demap_tone_o``
======= ===================================================================

Reasons and zeroing
~~~~~~~~~~~~~~~~~~~

The tone's reason is the merge (``reason_merge``, lowest erasure code wins) of:

* the reason of the job;
* ``ReasonEstMissing`` when the read returned ``wbuf_eq_rd_invalid_i`` or the
  word has ``valid = 0``, and otherwise the word's ``reason``;
* ``ReasonIllCond`` when the word's ``ill_cond`` bit is set.

When the merged reason is an erasure, every x_k and every SINR of the tone is
zero. Streams at and above the job's ``nstreams`` or ``NUM_STREAMS`` also have
x_k = 0 and SINR 0. Otherwise the SINRs are the word's codes, derated as
below. A tone with a saturation in any of steps 1 to 5, erased or not,
pulses ``events.sat[UnitEq]`` once, in the cycle it leaves the equalizer.

SINR derate
~~~~~~~~~~~

The job's derate d comes from the detector's verdict on a reuse packet
(:doc:`arith_track`, Derate) and is 256 for every other tone. It lowers
the SINR code of every stream k of the tone after the zeroing above. With
the code's fields e_s and f_s:

1. When d = 256 or e_s = 0, the code is unchanged.
2. Otherwise P = (128 + f_s) * d. P = 0 gives code 0.
3. Otherwise n = bitlen(P), at most 16, m' = floor(P / 2^(n - 8)), so
   128 <= m' < 256, and e' = e_s + n - 16.
4. When e' <= 0 the code is 0, and otherwise it is e' and f' = m' - 128.

The derated code is ``sinr[k]`` of the equalized tone. The derate takes
stages 9 and 10, beside the weight products, so it adds no latency.

Equalized tone
~~~~~~~~~~~~~~

``eq_demap_t`` (package ``lgm_back_pkg``) carries the tone to the demapper.
It is also the place to observe the equalized symbols.

=============================== ==============================================
Field                           Content
=============================== ==============================================
``x_hat[k].i``, ``x_hat[k].q``  x_k, signed Q12 (``XhatW`` = 16)
``sinr[k]``                     SINR code of stream k after zeroing and
                                the SINR derate
``reason``                      Merged reason
``last``, ``sinr_first``,       Copied from the job
``ru_last``, ``pkt_last_ru``,
``ctx``, ``ru``, ``nstreams``,
``bits_m1``, ``tag``,
``symbol``, ``tone``
=============================== ==============================================

Demapper
--------

``lgm_demap`` builds one LLR lane and one SINR sum for each of the
``NUM_STREAMS`` streams. It never reads x_k or the SINR of an unbuilt stream,
and the LLR lanes and SINR means of unbuilt streams are zero.

Constellation constants
~~~~~~~~~~~~~~~~~~~~~~~

With n bits per symbol, the I axis carries m_I = ceil(n/2) bits and the Q axis
m_Q = floor(n/2) bits, and an axis with m bits has M = 2^m points. The point
spacing a = sqrt(3 / (M_I^2 + M_Q^2 - 2)), with M_Q = 1 for BPSK, enters
through two constants per n. ``inv_a`` = round(2^12 / a) is 1/a in unsigned
Q12. ``a2_mant`` and ``a2_shift`` give a^2 = a2_mant * 2^-(15 + a2_shift),
with a2_shift = ceil(-log2(a^2)) and a2_mant = round(a^2 * 2^(15 + a2_shift)).
A ``bits_m1`` above 11 is treated as n = 12.

=== === === ======== ========= =========
n   m_I m_Q inv_a    a2_mant   a2_shift
=== === === ======== ========= =========
1   1   0   4096     32768     0
2   1   1   5793     32768     1
3   2   1   10033    43691     3
4   2   2   12953    52429     4
5   3   2   20886    40330     5
6   3   3   26545    49932     6
7   4   3   42171    39569     7
8   4   4   53405    49345     8
9   5   4   84540    39383     9
10  5   5   106968   49200     10
11  6   5   169180   39337     11
12  6   6   214014   49164     12
=== === === ======== ========= =========

Axis position and folding
~~~~~~~~~~~~~~~~~~~~~~~~~

On an axis with m >= 1 bits, the part x of x_k (Q12) gives the position u in
units of a with 10 fraction bits, clipped to the outermost points:

.. code-block:: text

   u = clip(rnd(x * inv_a, 14), -(M - 1) * 2^10, (M - 1) * 2^10)

This clip is the demapping rule and is not a saturation. Bits j = 0 (MSB) to
m - 1 of the axis come from the folding

.. code-block:: text

   t_0 = u
   t_j = 2^(m - j + 10) - |t_(j-1)|     for j = 1 to m - 1

``|t_j|`` is the distance from u to the nearest boundary at which bit j flips, and
the nearest point has bit j equal to 1 where t_j > 0. The distance from u to
the nearest point is ``e = ||t_(m-1)| - 2^10|``. The max-log metric of bit j, in
units of a^2 and scaled by 2^20, is

.. code-block:: text

   Q_j = (|t_j| + 2^10)^2 - e^2

Q_j also equals ``2^12 (h + 1)(|t_j| - 2^10 h)`` with ``h = floor(|t_j| / 2^11)``.
The hardware evaluates this form because it needs only one small multiply.

LLR scale
~~~~~~~~~

Each stream has one scale factor. Its SINR code is ``sinr[k]`` of the
equalized tone, which is the derated code, with the fields e_s and f_s,
and m_s = 128 + f_s. The derate g is ``ill_derate`` of the tone's context for
an ill-conditioned tone (reason 1) and 256 otherwise, and ``llr_scale`` comes
from the same context, ``seq_all_ctx_cfg_i[ctx]`` (a ``ctx`` above 4 reads
slot 0). The exact product

.. code-block:: text

   X = m_s * g * llr_scale

is below 2^32, and X * 2^(e_s - 34) is the SINR times g / 256 times
llr_scale / 256. When e_s = 0 or X = 0, every LLR of the stream is zero.

This value is limited to 2^ce, with the ceiling exponent ce taken from the
tone's n (the table below) and, for an ill-conditioned tone (reason 1), at
most ``LlrCeilingExp`` = 6 (64, or 18.1 dB). Both are in ``lgm_back_pkg``.
When

.. code-block:: text

   bitlen(X) + e_s >= 35 + ce

X is replaced by 2^31 and e_s by ce + 3, which is exactly the ceiling. Then
the exact product

.. code-block:: text

   P = X * a2_mant

is truncated to a 12-bit mantissa C = floor(P / 2^(bitlen(P) - 12)), and the
shift is sh = 81 + a2_shift - e_s - bitlen(P), with X and e_s taken after the
ceiling. A stream at the ceiling therefore has C = floor(a2_mant / 16) and
sh = 31 - ce + a2_shift.

=== === === === === === === === === === === === ===
n   1   2   3   4   5   6   7   8   9   10  11  12
=== === === === === === === === === === === === ===
ce  8   9   10  11  12  13  13  14  15  15  16  16
=== === === === === === === === === === === === ===

Near a decision boundary an error d of the symbol moves the LLR by about
4 a d rho llr_scale / 256, which stays within the 1 LSB allowance of the
accuracy targets' LLR bound only while rho llr_scale / 256 is limited. The
symbol x_k has 12 fraction bits and the position u 10 fraction bits in units
of a, so a symbol held exactly still carries up to half a step of each.
``ce`` is ``floor(log2(2^11 / (a (1 + 4 a))))``, which keeps both steps
within that allowance. It is 34.6 dB at 16-QAM, 43.1 dB at 256-QAM and 50.0 dB
at 4096-QAM before the rounding down to a power of two, and 33.1, 42.1 and
48.2 dB after it. Beside two equal or nearly
equal columns the inversion path and the R word hold each block of R under
the exponent of its largest entry, which is close to the inverse of the
loading, so the entries of the other streams keep only about 24 -
log2(SINR) bits, and their symbols carry an error that grows with the SNR
(:doc:`accuracy`, Soft bits beside equal columns). That error no derate
factor can cover, which is why a flagged tone has the lower ceiling of 64.

LLR of a bit
~~~~~~~~~~~~

The magnitude of bit j is mag_j = floor(C * Q_j / 2^sh), which is
rho * a^2 * Q_j * 2^-20 * llr_scale / 256 truncated toward zero, with rho the
SINR of ``sinr[k]`` times g / 256 (at most 2^ce * 256 / llr_scale) and C truncated as above. The LLR is

* L = min(mag_j, 127) when t_j <= 0 (bit value 0 favoured);
* L = -min(mag_j, 128) when t_j > 0.

This limit is the 8-bit saturation of the LLR and is not reported as a
saturation event. Because u is clipped, ``|L|`` on an axis with M points never
exceeds rho * a^2 * M^2 * llr_scale / 256, with a^2 taken as the rounded
constant ``a2_mant`` * 2^-(15 + a2_shift). That constant can exceed the exact
a^2 by up to 2^-16 of its value.

Because C is at least 2^11, mag_j is 128 or more whenever Q_j >= 2^(sh - 4).
Below that bound, C * Q_j is less than 2^(sh + 8), so mag_j is exactly bits
sh to sh + 7 of the product. The hardware uses this to find the saturation from
the leading bits of Q_j and keeps only an 8-bit window of the product. The
result is the same as the rule above for every shift.

Lanes and TUSER
~~~~~~~~~~~~~~~

Lane b of stream k is at bit 96k + 8b of TDATA. Lanes 0 to m_I - 1 carry the
I-axis bits MSB first, and lanes m_I to n - 1 the Q-axis bits MSB first.
Lanes at and above n, streams at and above ``nstreams`` and every lane of an
erased tone are zero.

========= ==================================================================
Bits      Field
========= ==================================================================
[3:0]     RU
[7:4]     Stream mask, bit k set for k < ``nstreams`` and k < NUM_STREAMS
[11:8]    Merged reason
[15:12]   n
[19:16]   Packet tag
[31:20]   Symbol
[43:32]   Tone
========= ==================================================================

The RU, stream-mask and n fields are zero for a tone with ``nstreams`` = 0 or
with reason 3 (descriptor error). TLAST is the job's ``last``.

SINR summary
~~~~~~~~~~~~

A tone with ``sinr_first`` whose merged reason is not an erasure adds, for
every stream k, the linear SINR lin = (128 + f_s) * 2^(e_s - 1) (zero when
e_s = 0) to the sum S_k, and adds one to the count N. The codes are the
derated ``sinr[k]`` of the equalized tone, taken before the derate g and the
ceiling. The
sums are exact in 50 bits and N has 13 bits.

A tone with both ``sinr_first`` and ``ru_last`` closes the RU after its own
contribution. Unless its reason is 3, the RU sends one beat with the tone's
tag and RU and the mean of every stream:

1. When N = 0 or S_k = 0 the mean is 0.
2. X = N * 2^(16 - bitlen(N)) is N normalized to 16 bits, and r is the
   reciprocal of X defined for ``lgm_recip`` with IW = 16, OW = 16 and
   SEEDW = 10 in :doc:`arith_common`.
3. The sum is truncated to a 16-bit mantissa,
   S' = floor(S_k * 2^(16 - bitlen(S_k))).
4. With R = S' * r, the mean has f = floor(R / 2^(bitlen(R) - 8)) - 128 and
   e = bitlen(R) + bitlen(S_k) - bitlen(N) - 38.
5. A mean with e < 1 becomes e = 1, f = 0, and one with e > 31 becomes e = 31,
   f = 127. Either clamp pulses ``events.sat[UnitDemap]`` once for the beat.

The sums and the count restart at zero after every tone with ``ru_last`` or
``last``, so an RU cut short by the end of its packet never mixes with the
next packet. The beat holds the tag in [3:0], the RU in [7:4], the mean of
stream k at bit 8 + 12k and zero in [63:56]. Its TLAST is the closing tone's
``pkt_last_ru``.

Output queues
-------------

Every LLR beat enters an output FIFO of ``LlrFifoDepth`` = 64 beats, behind
which one output register drives ``m_axis_llr``. The credit
``demap_seq_credit_o`` pulses once for each beat that moves from the FIFO to
the output register, together with ``events.tone_out`` and, for an erasure,
``events.erasure[reason]``. Because the sequencer admits a tone only against
a credit, the FIFO never overflows. The round trip from admission to credit
is about 30 cycles, well below 64, so a sink that is always ready sees one
beat per clock.

SINR beats go through a FIFO of 4 beats and their own output register. A beat
that finds this FIFO full is dropped and pulses ``events.sinr_dropped``, and
the LLR path never waits for it.

Soft reset
~~~~~~~~~~

While ``soft_reset_i`` is high, both units clear their pipelines, the FIFOs,
the SINR sums and the count. A beat already held in an output register stays
there until it is accepted. When the last beat accepted on a stream before
the soft reset ends (the held beat or an earlier one) did not carry TLAST, one
closing beat follows before any new beat:

* on ``m_axis_llr``, zero LLRs, reason 2 and TLAST, with the tag, symbol and
  tone of that last beat and zero RU, stream-mask and n fields;
* on ``m_axis_sinr``, the tag of that last beat in [3:0], zero elsewhere, and
  TLAST.

A closing beat returns no credit and is not counted as a tone. The demapper
ignores ``seq_demap_flush_i``, because tones admitted before a flush leave
with their own outcome.

Latency
-------

=============================================== =======
Path                                            Cycles
=============================================== =======
``seq_eq_valid_i`` to the weight read           4
``seq_eq_valid_i`` to ``eq_demap_valid_o``      19
``eq_demap_valid_i`` to the LLR FIFO push       9
``seq_eq_valid_i`` to ``m_axis_llr_tvalid``     30, with an empty FIFO
=============================================== =======
