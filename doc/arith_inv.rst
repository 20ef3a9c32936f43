Block inversion arithmetic
==========================

``lgm_inv4`` inverts the loaded Gram matrix P of one tone per clock with the
Strassen-type block method of "Low-Power Dynamic MIMO Detection for a 4x4
MIMO-OFDM Receiver" (section 3). P is split into the 2x2 blocks A, B and D
(C = B^H), and R = P^-1 is formed as

.. code-block:: text

   Ai = A^-1
   X  = C adj(A) / det(A)     (= C A^-1, so Ai B = X^H)
   E  = D - X B               (Hermitian)
   Ei = E^-1
   Z  = -X^H adj(E) / det(E)  (= -X^H Ei, the upper right block of R)
   F  = Ai - Z X              (= Ai + X^H Ei X)
   R  = [F, Z; Z^H, Ei]

X and Z are formed from the adjugate, and the reciprocal of the determinant
is applied last. The products with the adjugate are exact, so the
cancellation that an ill-conditioned A or E causes in ``C A^-1`` happens
before any rounding. Rounding ``A^-1`` first and multiplying afterwards
costs more than 20 dB of accuracy at condition number 100.

Two instances of ``lgm_inv2`` invert A and E. ``lgm_inv4`` normalizes and
inverts A, aligns R and sets the flags, and ``lgm_inv_block`` forms X, E, Z
and F from B and D together with the delay RAMs of those stages. Beside this
path, the same method runs on the unloaded Gram matrix P0 at 16 bits and
gives the condition estimate in ``lgm_inv_cond``. Its block path is a
second instance of ``lgm_inv_block``, built at 16 bits without the
determinant floor, the cancelled-pivot test and the Z output, and
``lgm_inv_cond_tail`` forms the trace product and compares it with the
limit. A build with ``NUM_STREAMS`` of 1 or 2 inverts block A alone and has
no block path (see `Two-stream build`_).

Every value below is an exact integer, and every step is defined bit for
bit. A model that follows this chapter reproduces the RTL output exactly,
given ``lgm_recip`` as defined in :doc:`arith_common`.

Formats
-------

W is the mantissa width: 24 (``InvW``) on the inversion path and 16
(``CondW``) in the condition estimate. A block is a set of W-bit two's
complement mantissas with one exponent, value ``m / 2^(W-1) * 2^e``, and a
zero flag that is set when all its mantissas are zero. A Hermitian 2x2 block
holds the components ``h11``, ``h22`` (real) and ``h12`` (complex, the upper
off-diagonal). A general 2x2 block K holds four complex entries ``K(i,j)``.

Exponents inside the unit are 12-bit signed integers. The stage bounds keep
them within about +-1,500, so they never wrap, and they are range checked
only at the output.

The input layout follows ``gram_inv_t`` as sent by ``lgm_gram``:

============ ===================================================================
Block        Components
============ ===================================================================
A            ``h11 = a.d11``, ``h22 = a.d22``, ``h12 = a.off12``, exponent ``a.exponent``
B            ``K(i,j) = b.entry[2i + j]``, exponent ``b.exponent``
D            ``h11 = d.d11``, ``h22 = d.d22``, ``h12 = d.off12``, exponent ``d.exponent``
A0           ``h11 = p0.d11``, ``h22 = p0.d22``, ``h12`` = pair (0,1), exponent 0
B0           ``K(i,j)`` = pair (i, 2+j), exponent 0
D0           ``h11 = p0.d33``, ``h22 = p0.d44``, ``h12`` = pair (2,3), exponent 0
============ ===================================================================

The 8-bit input exponents are sign-extended. The condition estimate does not
depend on the scale of P0, so ``p0.exponent`` is not used.

Normalization
-------------

``norm(x; WI, FI, e)`` takes a set of WI-bit signed integers x with FI
fraction bits and exponent e (value ``x / 2^FI * 2^e``) and returns a W-bit
block. Let ``rs(x)`` be the number of redundant sign bits of x in WI bits,
that is the number of bits below bit WI-1 that equal bit WI-1 before the
first one that differs (WI-1 for x = 0 and x = -1).

1. ``r = min over the set of rs(x)``.
2. If every x is zero, the result is the zero block: mantissas 0, exponent 0,
   zero flag set.
3. Otherwise every mantissa is ``y = floor(x * 2^(r + W - 1 - WI))`` and the
   exponent is ``e + WI - FI - r``.

The result meets the block-floating rule. The rounding is a floor on purpose:
it can never push the largest entry up to 1/2, so no second normalization
pass is needed. Its bias of half an LSB at 24 bits is far below the accuracy
target.

The inputs are normalized once on entry with ``norm(x; W, W-1, e)``, so a
block that ``lgm_gram`` sends all zero becomes the zero block with exponent 0.

2x2 Hermitian inverse
---------------------

``inv2(H, floor)`` takes a normalized Hermitian block H with exponent e. The
floor is a ``uf16`` value with exponent field ``ef`` and fraction ``ff``.

1. Determinant: ``det = h11 * h22 - (Re(h12)^2 + Im(h12)^2)``, value
   ``det * 2^(2e - 2W + 2)``.
2. Floor in the same units: ``fl = 0`` when ``ef = 0``. Otherwise, with
   ``s = ef + 2W - 44 - 2e``:

   * ``s > 2W - 13``: ``fl = 2^(2W-2) - 1``, and the saturation flag is set.
   * ``0 <= s <= 2W - 13``: ``fl = (1024 + ff) * 2^s``.
   * ``s < 0``: ``fl = floor((1024 + ff) * 2^s)``.

3. Floor and validity: ``floored = (fl > det)``, ``dd = max(det, fl)`` and
   ``invalid = (h11 <= 0) or (h22 <= 0) or (dd <= 0)``. Note that with
   ``ef = 0`` a negative determinant is raised to zero, so ``floored`` and
   ``invalid`` are both set.
4. Reciprocal input: for ``dd > 0``, ``lz`` is the number of leading zeros of
   dd as a (2W-2)-bit unsigned number and ``x = floor(dd * 2^lz / 2^(W-2))``,
   a W-bit value with its top bit set. For ``dd <= 0``, ``lz = 0`` and
   ``x = 2^(W-1)``.
5. Reciprocal: ``rc = lgm_recip(x)`` with IW = OW = W and SEEDW = 10. Then
   ``1 / det`` is approximately ``rc / 2^(W-1) * 2^sr`` with
   ``sr = lz - 2e``.
6. Inverse: the components ``h22 * rc``, ``h11 * rc``, ``-Re(h12) * rc`` and
   ``-Im(h12) * rc`` (exact products) in that order give
   ``Hi = norm(. ; 2W, 2W-2, lz - e)`` with ``h11``, ``h22``, ``h12`` in the
   same order.

``inv2`` returns Hi, rc, sr, ``floored``, ``invalid`` and the saturation
flag. The adjugate is ``adj(H) = (h22, h11, -h12)``, exact in W bits because
a normalized mantissa is never -2^(W-1).

Block operations
----------------

Every product is formed exactly, the two terms of each entry are added
exactly, and the result is normalized. A product with a zero operand is
therefore the zero block with exponent 0.

``kg(K, G, s)`` forms ``M = s K^H G`` for a general block K (exponent eK)
and a Hermitian block G (g11, g22, g12, exponent eG), with s = +1 or -1:

.. code-block:: text

   M(i,0) = s * ( g11 * conj(K(0,i)) + conj(g12 * K(1,i)) )
   M(i,1) = s * ( g12 * conj(K(0,i)) + g22 * conj(K(1,i)) )

and returns ``norm(M; 2W, 2W-2, eK + eG)``.

``hp(U, V)`` forms the Hermitian part of the product of two general blocks
and returns ``norm(.; 2W, 2W-2, eU + eV)``:

.. code-block:: text

   h11 = Re( U(0,0) V(0,0) + U(0,1) V(1,0) )
   h22 = Re( U(1,0) V(0,1) + U(1,1) V(1,1) )
   h12 = U(0,0) V(0,1) + U(0,1) V(1,1)

``scale(K, rc, sr)`` multiplies every component of a general block by rc
and returns ``norm(K * rc; 2W, 2W-2, eK + sr)``.

``sub(P, Q)`` forms P - Q of two normalized Hermitian blocks:

1. Common exponent: ``em = max(eP, eQ)`` when neither is zero, the exponent
   of the nonzero one when one is zero. Two zero blocks give the zero block.
2. Alignment: ``dP = min(em - eP, 2W)`` (0 when P is zero), likewise dQ.
   Every component p of P becomes ``floor(p * 2^W / 2^dP)``, likewise for Q.
   The clamp never changes a result, because a shift of 2W already leaves 0
   or -1.
3. Difference of the aligned components, exact in 2W+1 bits.
4. Result: ``norm(. ; 2W+1, 2W-1, em)``.

Every normalized mantissa lies in ``[-2^(W-2), 2^(W-2))``, so the difference
always fits in 2W bits, and ``norm(. ; 2W, 2W-1, em)`` gives the same block.
The RTL keeps 2W bits.

The four largest operations are built from repeated modules, so that each
module can be laid out alone (see :doc:`timing`). The repeated modules hold the
registers of the single module they replace, in the same stages, so the
results and the latencies above are unchanged. The normalization, the exponent
add and the exponent delay line of each operation stay in its top module, and
``lgm_inv2`` also keeps the delay lines of the adjugate, the exponents and the
flags. ``lgm_inv2_det`` registers the negated adjugate as the first stage of
that line.

.. list-table::
   :header-rows: 1

   * - Operation
     - Module
     - Built from
   * - ``kg``
     - ``lgm_inv_kg``
     - four ``lgm_inv_kg_entry``, one per entry M(i,j), each with the product
       of the diagonal term of G, the product of g12 and the two sums
   * - ``hp``
     - ``lgm_inv_hp``
     - four ``lgm_inv_hp_part``, for h11, h22, Re(h12) and Im(h12), each with
       the two products of its terms and their sum
   * - ``scale``
     - ``lgm_inv_scale``
     - four ``lgm_inv_scale_entry``, one per complex entry
   * - ``inv2``
     - ``lgm_inv2``
     - ``lgm_inv2_det`` (steps 1 to 4), ``lgm_recip`` (step 5) and two
       ``lgm_inv_scale_entry`` (step 6, the first on the pair ``h22``, ``h11``
       and the second on ``h12``)

Every complex multiply is a whole ``lgm_cmul``. Where a sum reads only the real
or only the imaginary part of a product, or an operand is real, synthesis
removes the unused half of the multiplier.

Inversion path
--------------

With W = 24 and ``floor = det_floor`` of the tone's context slot
(``seq_all_ctx_cfg_i[hdr.ctx]``):

.. code-block:: text

   An, Bn, Dn        = norm(A), norm(B), norm(D)
   Ai, rcA, srA      = inv2(An, floor)
   X                 = scale(kg(Bn, adj(An), +1), rcA, srA)
   E                 = sub(Dn, hp(X, Bn))
   Ei, rcE, srE      = inv2(E, floor)
   Z                 = scale(kg(X, adj(E), -1), rcE, srE)
   F                 = sub(Ai, hp(Z, X))

When two columns of H are equal or nearly equal and the load is small, D - XB
cancels a diagonal entry of E down to the rounding level of 24 bits, while
det(E) can still lie above the floor. Each diagonal entry of E is therefore
compared with the same entry of Dn. Let ``e1, e2`` be E h11 and E h22 with
exponent ``eE``, and ``d1, d2`` be Dn h11 and Dn h22 with exponent ``eD``, all
as the signed integers defined above (a zero block has mantissas 0 and
exponent 0). With ``s = eE - eD + 16``, entry k of E is cancelled when

.. code-block:: text

   dk > 0  and  ek * 2^s < dk   (exact)

that is, when the value of the entry of Dn is positive and the value of the
entry of E lies below 2^-16 of it. A zero or negative ``ek`` is therefore
cancelled whenever ``dk`` is positive, and a zero block E cancels every entry
with a positive ``dk``. An entry with ``dk`` of zero or below is never
cancelled. The test is exact for every exponent. Because every normalized
mantissa is below 2^22 in magnitude, for positive ``ek`` and ``dk`` it reduces
to a 22-bit compare: ``ek <= floor((dk - 1) / 2^s)`` for ``s >= 0``, which
never holds for ``s >= 22``, and ``floor(ek / 2^-s) < dk`` for ``s < 0``,
which always holds for ``s <= -22``. The test runs on the inversion path
only, whatever the floor (``ef = 0`` included), and it sets
``det_floored`` alone, never ``invalid`` or a saturation cause. The
condition estimate has no such test. The threshold is 2^-16 because beside
two equal full-scale columns E cancels to 2^-17 or 2^-18 of D, where the
entries of R for the weak streams keep only 3 to 6 bits, and since Dn_kk /
E_kk cannot exceed the condition number of the loaded P, every tone that
the test floors is also flagged at the reset PIVOT_LIMIT.

R takes one common exponent ``eR``, the largest exponent among the nonzero
blocks F, Z and Ei (0 when all three are zero). Every component x of a
nonzero block with exponent eb becomes ``floor(x / 2^min(eR - eb, W))``. The
block with the largest exponent keeps its mantissas, so R meets the
block-floating rule.

======================== =========================================
``inv_out_t`` field      Source
======================== =========================================
``diag`` element 0, 1    F h11, F h22
``diag`` element 2, 3    Ei h11, Ei h22
``off[0]`` (R01)         F h12
``off[1]`` (R02)         Z(0,0)
``off[2]`` (R03)         Z(0,1)
``off[3]`` (R12)         Z(1,0)
``off[4]`` (R13)         Z(1,1)
``off[5]`` (R23)         Ei h12
``exponent``             eR, value ``mantissa * 2^(exponent - 23)``
======================== =========================================

``diag`` element k sits at bits ``[24k +: 24]`` of the field.

Condition estimate
------------------

With W = 16 and no floor (``ef = 0``), the same steps run on P0:

.. code-block:: text

   A0n, B0n, D0n     = norm(A0), norm(B0), norm(D0)
   A0i, rcA0, srA0   = inv2(A0n, 0)
   X0                = scale(kg(B0n, adj(A0n), +1), rcA0, srA0)
   S0                = sub(D0n, hp(X0, B0n))
   S0i, rcS0, srS0   = inv2(S0, 0)
   Z0                = scale(kg(X0, adj(S0), -1), rcS0, srS0)
   F0                = sub(A0i, hp(Z0, X0))

The diagonal of the inverse of P0 is then ``g = (F0.h11, F0.h22, S0i.h11,
S0i.h22)``. Stream k is active when ``k < n``, with ``n = min(nstreams,
NUM_STREAMS)``, and the estimate is the product of the traces of P0 and of
its inverse over the active streams:

.. code-block:: text

   c = tr(P0) * tr(P0^-1)

``lgm_gram`` decouples the unused streams, so the active part of the inverse
is the inverse of the active part of P0. For a Hermitian positive definite
matrix the trace product depends only on the eigenvalues, and it lies
between cond(P0) and n^2 cond(P0) whatever the eigenvectors. Because P0
carries no loading, cond(P0) is cond(H)^2 at every SNR and for any
LOAD_FLOOR. In exact arithmetic a limit L therefore flags every tone with
cond(H) of at least ``sqrt(L)`` and no tone with cond(H) below ``sqrt(L) /
n``. A tone with one active stream has an estimate within 2^-12 of 1 after
rounding, so at a limit of 1.0 (``0x8000``) whether such a tone is flagged
depends on its power. A limit of 0 flags every tone.

At 16 bits the rounding of P0 and of its Schur complement lifts the
smallest eigenvalue of a nearly singular P0 to the rounding level, so the
estimate of such a channel stays above a few thousand, or the inversion of
P0 fails and the tone is bad. The reset limit of 2,048 (``pivot_limit =
0xAC00``) lies a factor of about 5 above the largest estimate at condition
number 10 (408 in exact arithmetic at four streams and 413 after rounding,
for two weak directions) and a factor of about 2 below the smallest
estimates found at condition number 100 and above (4,089 in the sweep at
condition number 100, and 4,509 at 1,044 for a channel found by moving H
one LSB at a time), see :doc:`accuracy`. Note that a ratio of LDL pivots in one stream order
cannot separate the bins, because a matrix L D L^H with equal pivots can
have any condition number.

The estimate is formed as follows. Every value is an exact integer and is
used only when the tone is not bad, in which case every term below is
positive.

1. ``tp``: the sum of the active raw mantissas among ``p0.d11`` to
   ``p0.d44``, an unsigned 17-bit integer with value ``tp / 2^15``.
2. ``gF = F0.h11 + F0.h22`` when stream 1 is active, else ``F0.h11``, with
   exponent ``eF0``. ``gS = S0i.h11 + S0i.h22`` when stream 3 is active,
   else ``S0i.h11``, with exponent ``eS0i``. Both are unsigned 16-bit
   integers with value ``gX * 2^(eX - 15)``.
3. ``tg``: gF with exponent ``eg = eF0`` when stream 2 is not active.
   Otherwise ``eg = max(eF0, eS0i)`` and

   .. code-block:: text

      tg = floor(gF / 2^min(eg - eF0, 16)) + floor(gS / 2^min(eg - eS0i, 16))

   an unsigned 17-bit integer with value ``tg * 2^(eg - 15)``.
4. The float of a positive integer m below 2^17 with value ``m * 2^(e -
   15)`` is an unsigned 16-bit u with its top bit set and an exponent x,
   value ``u / 2^16 * 2^x``: with b the number of bits of m (1 to 17),
   ``u = floor(m * 2^(16 - b))`` and ``x = e - 15 + b``. For b = 17 the
   lowest bit of m is dropped. ``(u_p, x_p)`` is the float of tp with e = 0
   and ``(u_g, x_g)`` that of tg with e = eg.
5. The tone is bad when an active diagonal of P0 is not positive, A0's
   ``inv2`` is invalid, an active entry of g is not positive, or stream 2 is
   active and S0's ``inv2`` is invalid.

With the ``pivot_limit`` register of the tone's context slot as ``L``
(``uf16``: ``eL``, ``fL``), ``ill_cond`` is set for a tone with at least one
active stream when the tone is bad, when ``eL = 0``, or when

.. code-block:: text

   u_p * u_g * 2^(x_p + x_g - 32)  >=  (1024 + fL) * 2^(eL - 42)

holds exactly. A tone with no active stream is never flagged.

Flags and special tones
-----------------------

=============== ================================================================
Output          Rule
=============== ================================================================
``ill_cond``    condition estimate, for a real tone with an active stream
``det_floored`` either ``inv2`` of the inversion path has ``floored`` set, or
                either diagonal entry of E is cancelled
``invalid``     either ``inv2`` of the inversion path is invalid, or eR lies
                outside -128 to 127
=============== ================================================================

An invalid tone leaves with every mantissa and the exponent of R at zero,
and its ``hdr.reason`` becomes ``reason_merge(hdr.reason,
ReasonInvInvalid)``. ``events.inv_invalid`` and ``events.ill_cond`` pulse
once for every real tone whose flag is set.

Two-stream build
----------------

With ``NUM_STREAMS`` of 1 or 2 no tone has more than two streams, since an RU
table with more streams than ``NUM_STREAMS`` is a descriptor error
(:doc:`interface`). ``lgm_gram`` then sends B = 0 and D with zero
off-diagonal, and the block path reduces to the inverse of A: X and Z are
zero blocks, and ``sub(Ai, 0)`` returns Ai unchanged, so F = Ai. This build
(``BlockPath`` clear) forms only

.. code-block:: text

   An                = norm(A)
   Ai, rcA, srA      = inv2(An, floor)
   F                 = Ai

with R = [F, 0; 0, 0]: Z and Ei leave as zero blocks, eR is the exponent of
F (0 when F is zero), and ``det_floored``, ``invalid`` and the saturation
causes come from ``inv2`` of A and from eR alone. The condition estimate
likewise forms only ``A0n`` and ``A0i = inv2(A0n, 0)`` and takes F0 = A0i. It
never reads S0i at two active streams, so its flag is the same. B, D and the
entries of P0 outside A0 are not read.

For every tone this build can carry, the output equals that of the block
path in every field but ``diag`` elements 2 and 3, which the block path
fills with the diagonal of Ei and this build leaves zero. Those are entries
of unused streams, which ``lgm_wgen`` never reads. The other fields agree for
the following reasons. With one or two streams ``lgm_gram`` replaces the
unused diagonals by the largest active one, m, so D is ``(m, m, 0)`` and
rounds and normalizes exactly as the entry m of A, with the same exponent
(with ``nstreams = 0``, A and D are the same block). Hence ``det(A) <=
det(D)``, E = D, both floors use the same exponent, and every flag of E
implies the same flag of A. With E = Dn no diagonal entry of E is
cancelled. For a valid A the exponent of Ei never exceeds that of F, which
was checked for every possible m against every reciprocal of ``lgm_recip``
at 24 bits (the reciprocal is not monotonic at six points, and none of them
is reached), so eR is the same. For an invalid A, R is zero
in both builds, and eR could differ only at the ends of the 8-bit range,
which the block exponents of ``lgm_gram`` (at least -29) keep it far from.
The unit test runs this build on its cases of at most two streams and
compares every field with the model.

Saturation event
----------------

``events.sat[UnitInv]``, counted in CNT_SAT[2] ("cycles with a saturation in
unit 2"), has three causes, all on the inversion path:

=============== ================================================================
Cause           Rule
=============== ================================================================
floor of A      ``inv2(An, floor)`` saturates its floor (``s > 2W - 13``)
floor of E      ``inv2(E, floor)`` saturates its floor
exponent        eR lies outside -128 to 127 (the tone is then also invalid)
=============== ================================================================

The condition estimate runs ``inv2`` with no floor, so it never saturates,
and no other step of the unit saturates. The two-stream build has no E, and
its floor of A saturates exactly when the block path's floor of E would, so
the count is the same in both builds. The two floor flags travel with the
tone through the pipeline, and the exponent is checked in the last stage.
The event is the OR of the three causes and is pulsed in exactly one cycle
per tone: the cycle in which the tone leaves ``lgm_inv4``, that is with
``inv_wgen_valid_o`` set. A tone with two or three causes pulses once. A
dummy slot never pulses, and a real tone pulses whatever its other flags
(an invalid tone, a tone with ``nstreams = 0`` and an ill-conditioned tone
included). A slot cleared by a soft reset before it leaves never pulses.

One tone leaves per cycle at most, so CNT_SAT[2] steps by exactly the number
of real tones that leave ``lgm_inv4`` with at least one cause. A reference
model predicts it by counting, over the inverted real tones, those whose
``inv2`` of A or of E saturated its floor or whose eR lies outside the 8-bit
range, with no regard to stage or timing.

A dummy slot passes with its header unchanged, every flag clear, R zero and
no event. A tone with ``nstreams = 0`` is inverted as sent and never flagged
ill-conditioned. Because ``lgm_gram`` replaces unused streams with decoupled
rows and columns, the active part of R equals the inverse of the active part
of P. ``lgm_wgen`` forces the SINR of a tone with ``det_floored`` set to the
lower clamp, so the floor can never raise a SINR.

Latency
-------

One slot enters every clock and leaves exactly ``InvLatency`` cycles later.

=============== ====== =================================================
Constant        Cycles Span
=============== ====== =================================================
``InvLatency``  62     ``gram_inv_valid_i`` to ``inv_wgen_valid_o``
``CondLatency`` 55     P0 to the flag, inside ``InvLatency``
=============== ====== =================================================

Both latencies are the same in the two-stream build, whose shorter path is
made up by delay lines.

The complex multiplies of the condition estimate take two stages, and those
of the inversion path take three in the split form of ``lgm_cmul``.

The blocks wait for their partners in delay lines. The long lines are held in
register-file RAMs (``lgm_inv_delay_ram`` over ``lgm_ram_1r1w``), and lines of
equal length share one RAM. In the inversion path one RAM of 16 stages holds
the lines from the input normalization to X and from E to Z, and one RAM of 13
stages holds those from X to E and from Z to F. The tone header, A^-1 and the
flags of both inversions ride in the same RAMs across these spans. The
condition estimate has the same pair at 14 and 10 stages. The lines in front
of each scaling (four stages, five in the condition estimate), the lines
inside ``lgm_inv2``, and the parts of D and A^-1 that outlast their RAM span
stay in flops. The diagonal of Dn and its exponent wait in flops beside the
difference that forms E, and ``lgm_inv_cancel`` tests E against them in two
stages. Its flag is delayed in flops to the end of ``inv2`` of E, where it
joins the floor flag of E, so the test adds no latency. The RAM read pointer runs one entry less than the delay behind
the write pointer, so the read register supplies the last stage and a read
never meets the address being written.

The two-stream build has one RAM of 42 stages, which carries A^-1, its flags
and the tone header from the end of ``inv2`` of A (stage 18) to the output
stage (stage 60, ``TimeF``). The header reaches stage 18 in flops. Its
condition estimate forms the flag at stage 21, five stages after A0^-1 is
ready, from the diagonal sum of P0, the stream count and the limit carried
there in flops, and delays the one-bit flag to ``CondLatency``.

The stage registers, the block differences (``lgm_inv_sub``) included, are
clocked on every cycle and have no enable. While no slot is in flight they
work on the output of ``lgm_gram``, which is held between slots, so they
settle at constant values and stop toggling. The delay RAMs are stepped by
the enable ``pipe_en``, which is asserted while ``gram_inv_valid_i`` or any
slot valid inside ``lgm_inv4`` is set, so an idle cycle costs no RAM access.
Every RAM registers ``pipe_en`` itself and steps one cycle after it, with
separate registers for the macro write enables, the macro read enables and
the pointers, so that no enable net leaves a RAM. Each RAM span starts at
least one stage after ``TimeIn`` and ends by ``TimeF`` of the inversion path,
or by ``CondLatency`` in the condition estimate, which receives the same
enable on ``slot_en_i``. A slot therefore keeps the registered enable
asserted on every cycle it spends in any of the RAMs, and its RAM delay stays
equal to the delay of the free-running flops around it. Between
slots a RAM holds its last read data, which after reset may be an entry never
written, and the free-running stages behind it work on that value. ``lgm_wgen``
reads R only with ``inv_wgen_valid_o``, every event output is qualified by
the same valid, and the operand check of the block differences
(``lgm_inv_sub_checker``) looks only at cycles whose slot valid of
``lgm_inv4`` is set at that stage, so the values that pass between slots are
never used.
