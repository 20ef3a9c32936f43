Shared arithmetic helpers
=========================

The helpers in ``rtl/common`` are exact integer circuits. This section defines
their results bit for bit, so that you can implement the same functions in the
reference model. Every helper advances only in a cycle with ``en_i`` asserted,
and its latency is counted in such cycles. Data flops carry no reset.

Complex multiplier and adder tree
---------------------------------

``lgm_cmul`` returns the full-precision product ``a*b`` (or ``a*conj(b)`` when
``CONJ_B`` is set) on ``AW+BW+1`` bits, so it cannot overflow and needs no
saturation flag. ``lgm_add_tree`` returns the full-precision sum of its ``N``
signed entries on ``IW + clog2(N)`` bits. Any scaling or rounding of these
results belongs to the unit that uses them.

.. list-table::
   :header-rows: 1

   * - Helper
     - Latency (cycles)
     - Result
   * - ``lgm_cmul`` (``STAGES`` = 2)
     - 2
     - exact, operands up to 18 bits
   * - ``lgm_cmul`` (``STAGES`` = 3)
     - 3
     - exact, both operands split in halves, for operands above 18 bits
   * - ``lgm_add_tree``
     - clog2(N), 0 for N = 1
     - exact
   * - ``lgm_normalize``
     - 2
     - exact shift, see below
   * - ``lgm_recip``
     - 4
     - rounded, see below
   * - ``lgm_ru_lookup``
     - 2
     - first valid RU whose range holds the tone

Block-floating normalization
----------------------------

``lgm_normalize`` takes ``N`` two's-complement entries of ``W`` bits and
returns them normalized to the block-floating rule (1/4 <= max|entry| < 1/2).
For entry ``x``, let ``d(x)`` be the ``W-1`` low bits of ``x`` XORed with its
sign bit. Let ``D`` be the OR of ``d(x)`` over all entries, and let ``c`` be the
number of leading zeros of ``D`` counted from bit ``W-2`` (``c = W-1`` when
``D`` is zero). ``c`` is the number of redundant sign bits of the largest
entry.

.. list-table::
   :header-rows: 1

   * - Condition
     - ``y_o`` (each entry)
     - ``shift_o``
     - ``zero_o``
   * - every entry is zero
     - 0
     - 0
     - 1
   * - ``c`` = 0
     - ``x >>> 1`` (floor)
     - -1
     - 0
   * - ``c`` >= 1
     - ``x << (c - 1)``, exact
     - ``c - 1``
     - 0

``shift_o`` is the left shift applied, so the exponent of the set must be
lowered by ``shift_o`` to keep its value. A set of entries that are all -1 LSB
is not zero and is shifted by ``W-2`` to -1/4. ``SW`` must hold ``W-2`` as a
signed number.

Reciprocal
----------

``lgm_recip`` takes ``x_i`` of ``IW`` bits with its MSB set, which is the value
``x = x_i / 2^IW`` in [1/2, 1). It returns ``r_o`` of ``OW`` bits, the value
``r_o / 2^(OW-1)``, close to ``1/x``. An input with its MSB clear gives an
undefined result. The following integer names are used.

.. list-table::
   :header-rows: 1

   * - Name
     - Definition
   * - ``S`` (seed fraction bits)
     - ``SEEDW + 2``
   * - ``C`` (correction fraction bits)
     - ``OW + 2``
   * - ``P`` (product fraction bits)
     - ``IW + S``
   * - ``K`` (output shift)
     - ``S + C - (OW - 1)``

The seed table has ``2^SEEDW`` entries. Entry ``i`` is ``1/x`` at the middle
of its interval, rounded half up to ``S`` fraction bits:

.. code-block:: text

   D    = 2^(SEEDW+1) + 2*i + 1
   seed = floor((2^(S+SEEDW+3) + D) / (2*D))

It is indexed by the ``SEEDW`` bits of ``x_i`` just below the MSB,
``i = x_i[IW-2 : IW-1-SEEDW]``. The table is a function evaluated at
elaboration, so no generated file is involved. One Newton step follows, with
every shift rounding half up:

.. code-block:: text

   prod = x_i * seed                                  (P fraction bits)
   corr = (2^(P+1) - prod + 2^(P-C-1)) >> (P - C)     (C fraction bits, 2 - x*r0)
   r    = (seed * corr + 2^(K-1)) >> K                (OW-1 fraction bits)
   r_o  = min(r, 2^OW - 1)

The clamp acts only at ``x = 1/2``, where the exact result 2 does not fit. The
configuration must satisfy ``IW > SEEDW``, ``IW + SEEDW + 2 > OW + 2`` and
``OW >= SEEDW + 3``.

Accuracy
~~~~~~~~

The seed has a relative error below ``1.25 * 2^-(SEEDW+1)``, so the Newton step
leaves less than ``2^-(2*SEEDW)``, and rounding with the clamp adds at most one
output LSB. The relative error of ``r_o`` against ``1/x`` is therefore below
``2^-(2*SEEDW) + 2^-(OW-1)``. The unit test checks the bits against the
definition above and measures the error.

.. list-table::
   :header-rows: 1

   * - IW
     - OW
     - SEEDW
     - Inputs checked
     - Max relative error
     - Bound
   * - 16
     - 16
     - 10
     - all 32,768
     - 1.70e-5
     - 3.15e-5
   * - 24
     - 24
     - 10
     - every 61st (137,520)
     - 3.20e-7
     - 1.07e-6

Note that a 10-bit seed limits a 24-bit result to about 21.6 bits. If your
unit needs the full 24 bits, you must raise ``SEEDW`` to 12, at four times the
table size.
