Accuracy
========

The accuracy of Loge-MMSE is set by the widths of the preprocessing path
and measured against a float64 MMSE detector that sees the same quantized
channel estimates and noise variances. The channels are seeded i.i.d.
Rayleigh 8 x 4 draws whose singular values are replaced, keeping both
singular bases, by a set with condition number 10, 30, 100, 1,000 or
10,000. Half of the channels of a bin have log-spaced singular values and
half have one weak direction. The noise variance of every chain is set
from the mean received power per chain and the SNR point (0, 10, 20, 30
and 40 dB), then rounded to the descriptor's 12-bit format.

The figures follow the specification's accuracy targets:

* the equalized-symbol error energy of the unbiased outputs relative to
  the float64 outputs, summed over all tones of a bin, must be at most
  -40 dB up to condition number 100,
* every stream's SINR must lie within 0.5 dB of the float value up to
  condition number 100,
* every tone of the condition-1,000 and condition-10,000 bins must be
  flagged, and every LLR
  must satisfy \|L_hw\| <= 10^(1/20) \|L_float\| + 1 LSB after the same
  saturation.

Width selection
---------------

``make widths`` runs ``dv/model/widths.py``, a parameterized fixed-point
version of the preprocessing algorithm. It forms the Gram matrix from the
normalized 16-bit H with the diagonal loading, splits it into 2 x 2 blocks
that are each normalized to the block-floating rule, and inverts it by the
Strassen-type block method with a renormalization before every multiply
and inversion stage. As in :doc:`arith_inv`, the off-diagonal blocks are
formed from the adjugates of A and of the Schur complement, and the
reciprocal of each determinant, taken from a seed table and one Newton
step, is applied last. R leaves under one exponent, G = R H^H is rounded to
the weight width with one exponent per tone (largest entry in 1/2 to 1),
without the row shift of the design, the SINR is rounded to its 12-bit
format, and the gain is 1 + c with c = MSE / (1 - MSE) rounded to an 8-bit
mantissa. The
error energy is the expectation over the received covariance, so it
carries no symbol noise. The channels have an RMS entry of 2^-3. The LLR
check draws four symbol vectors per tone at 2, 6 and 10 bits per symbol
with LLR_SCALE = 512 and an ill-conditioned derate of 64/256.

The table gives the worst bin up to condition number 100 for each width,
with the other two held at the chosen values, from 400 channels per bin
(2,000 per SNR point). The LLR column counts the LLRs over the bound in the
bins above condition number 100, out of about 1.15 million.

========= ========= =========== ============ ========== =========
Path bits Seed bits Weight bits Symbol error SINR error LLRs over
========= ========= =========== ============ ========== =========
18        10        14          -20.9 dB     0.80 dB    818
20        10        14          -32.8 dB     0.22 dB    14
24        10        14          -49.0 dB     0.03 dB    0
28        10        14          -49.8 dB     0.02 dB    7
24        8         14          -48.4 dB     0.04 dB    0
24        12        14          -49.1 dB     0.02 dB    0
24        10        12          -37.7 dB     0.03 dB    0
24        10        16          -55.6 dB     0.03 dB    0
========= ========= =========== ============ ========== =========

The chosen widths are a 24-bit path from P to R (InvW), a 10-bit
reciprocal seed and 14-bit weight mantissas (WeightW). They meet every
target, with 9.0 dB of margin on the symbol error. A 12-bit weight misses
the -40 dB target, and a path of 20 bits or less misses it as well. The
seed width matters little once it reaches 8 bits, because the Newton step
squares its error.

At the chosen widths, the symbol error and SINR error per bin and SNR
point are as follows.

========= ============== ============== ============== ============== ==============
Condition 0 dB           10 dB          20 dB          30 dB          40 dB
========= ============== ============== ============== ============== ==============
10        -59.9 / 0.02   -65.7 / 0.02   -69.0 / 0.02   -67.5 / 0.02   -67.2 / 0.02
30        -59.0 / 0.02   -61.8 / 0.02   -64.3 / 0.02   -59.8 / 0.02   -58.3 / 0.02
100       -58.0 / 0.02   -60.3 / 0.02   -61.8 / 0.02   -56.4 / 0.02   -49.0 / 0.03
========= ============== ============== ============== ============== ==============

Condition estimate
~~~~~~~~~~~~~~~~~~

The condition estimate of :doc:`arith_inv` is the product of the traces of
P0 and of its inverse, with P0 unloaded and rounded to 16 bits. Because P0
carries no loading, the estimate of a channel is the same at every SNR and
every LOAD_FLOOR. ``python3 dv/model/cond_ranges.py`` computes its range
per bin with the bit-accurate model, for 4,000 channels per bin drawn as in
the sweep (seed ``rayleigh_widths``) and for 1,000 channels per bin whose
weak direction is spread evenly over the four streams. A tone whose
inversion of P0 fails is flagged whatever the limit and is left out of the
ranges. ``make widths`` still prints the earlier largest-diagonal product.

========= ================ ======= ================ =======
Condition Sweep channels   Failed  Spread channels  Failed
========= ================ ======= ================ =======
10        161 to 315       0       146 to 203       0
30        991 to 3,252     0       990 to 1,425     0
100       4,089 and above  32      6,712 and above  0
1,000     13,554 and above 2,176   15,334 and above 555
10,000    23,769 and above 2,832   13,670 and above 799
========= ================ ======= ================ =======

Run on the model with the load floor of 2^-20 still in P0, the same
script gave the same ranges within one unit, and 3 to 94 fewer failed
inversions in the bins of condition number 100 and above. The flagged
shares of the sweep channels are as follows.

============= ========== ========== ========== ========== ===========
Pivot limit   Cond 10    Cond 30    Cond 100   Cond 1,000 Cond 10,000
============= ========== ========== ========== ========== ===========
1,024         0 %        99.98 %    100 %      100 %      100 %
2,048 (reset) 0 %        50.0 %     100 %      100 %      100 %
4,096         0 %        0 %        99.98 %    100 %      100 %
============= ========== ========== ========== ========== ===========

The sampled channels do not reach the edges of the bins, so the channels
below were chosen against the estimate. The condition-10 channel has the
singular values 1, 1, 0.1 and 0.1 and the largest estimate of 3,000 such
draws. Its trace product is 408 in exact arithmetic. The two searched
channels were found by moving the entries of H one LSB at a time towards a
smaller estimate. The 16-bit Schur complement of P0 lifts their weak
eigenvalue well above its exact value, so their estimates lie far below
the exact trace products (362,826 at condition number 1,044). Their
integer entries are kept in ``dv/model/channels.py``, and
``cond_ranges.py`` prints their estimates too.

=========================== ================ ================= ============
Channel                     Condition number Estimate          Reset limit
=========================== ================ ================= ============
Columns 0 and 2 equal       singular         inversion fails   flagged
Two weak directions         10.0             413.7             not flagged
Searched                    100.8            5,265             flagged
Searched                    1,044            4,509             flagged
=========================== ================ ================= ============

The reset value of PIVOT_LIMIT, 2,048 (``0xAC00``), therefore lies a factor
of 5.0 above the largest estimate found at condition number 10 and a factor
of 2.0 below the smallest found at condition number 100 and above, which
is the sweep's 4,089 at condition number 100. No channel of condition
number 100 or more has been found below the limit, but the margin of about
2 holds only for the channels searched so far. The limit flags the half of
the condition-30 bin that has one weak direction (estimates near 2,700),
whose LLRs are then only derated. The spread channels of condition number
30 stay below it.

Model test ``model_equal_columns_load`` runs 100 channels with two equal
columns and 300 channels of condition number 10,000 at LOAD_FLOOR
0x00040000, 0x00080000 and 0x00400000. Every tone is flagged, and where
the inversion of P0 succeeds the smallest estimates are 33,104 and 34,361.
Model test ``model_one_stream`` evaluates a one-stream P0 at each of the
8,192 normalized diagonals. The estimate lies within 2^-12.8 of 1, and a
limit of 1.0 (``0x8000``) flags 989 of the diagonals, while ``0x7FFF``
flags all of them and ``0x8001`` none.

A ratio of LDL pivots cannot replace this estimate. ``make widths`` prints
its range per bin. In exact arithmetic it falls to 100 at condition number
1,000 (94 with P0 at 16 bits), while it reaches 670 at condition number 30
and 7,800 at condition number 100, so no limit separates the bins. These
ratios come from a run with the load floor still in P0, which was not
repeated.

Specified arithmetic
--------------------

The bit-accurate model follows the datapath chapters exactly, so its
figures are those that the RTL must reproduce. ``python3
dv/model/accuracy.py --model`` measured them on 20,000 channels (800 tones
per condition bin and SNR point, cases written by ``gen_cases.py --only
acc_ --accuracy-tones 800``) with the trace estimate of :doc:`arith_inv`,
PIVOT_LIMIT at its reset value of 2,048 and the reset values of every other
threshold. The channels of these cases have an RMS entry of 2^-4, so that
the received samples stay clear of full scale, and the bits per symbol are
2, 4, 6, 8 and 10 from 0 to 40 dB. Every fourth channel of a case (tones
3, 7, 11 and so on) has its weak direction spread evenly over the four
streams. Its right singular basis is a 4-point DFT basis with random
phases, and its singular values are 1, two values drawn between the ends,
and 1 over the condition number. Of the other channels, two thirds have
log-spaced singular values and one third has one weak direction, as
described above. The table gives the worst SNR point of each bin, and the
flagged share of the bin and of its spread channels, which is the same at
every SNR point.

========= ============ ========== =========== ============= ===============
Condition Symbol error SINR error LLRs over   Flagged tones Spread, flagged
========= ============ ========== =========== ============= ===============
10        -51.2 dB     0.03 dB    0 of 96,000 0 %           0 %
30        -50.2 dB     0.03 dB    0 of 96,000 25.0 %        0 %
100       -48.6 dB     0.04 dB    0 of 96,000 100 %         100 %
1,000     -2.6 dB      42.04 dB   0 of 96,000 100 %         100 %
10,000    -0.8 dB      42.54 dB   0 of 96,000 100 %         100 %
========= ============ ========== =========== ============= ===============

Every target is met. The worst points of the condition-10 and
condition-30 bins lie at 0 dB, where c is near one and its 7-bit fraction
holds the gain 1 + c within about 2^-7 of its value. Above 20 dB those
bins lie below -59 dB. The flagged quarter of the condition-30 bin is
exactly its one-weak-direction channels, whose LLRs are derated while their
symbols and SINRs stay within the targets. Above condition number 100 the
symbol and SINR errors carry no target, and they grow at 30 and 40 dB
because the 24-bit path cannot resolve the weak direction there. The derate
and the ceiling of flagged tones keep their LLRs inside the bound.

Soft bits beside equal columns
------------------------------

A tone whose columns 0 and 2 are equal and at full scale is flagged, but
its Schur complement E stays above the cancelled-pivot threshold at SNRs up
to 40 dB, so the tone is not floored and streams 1 and 3 keep SINRs near the
float values (up to the 42.1 dB of the reset SINR clamp). The largest entry
of R is then close to the inverse of the loading, about 2^13 times the
entries of streams 1 and 3, and sets the exponent of the blocks F, Z and
E^-1 and of the R word. Those entries keep about 10 of their 24 bits, so the
symbols of streams 1 and 3 carry an error that grows by about 10 dB for
every 10 dB of SNR.

The figures below come from a bit-accurate sweep of 300 recompute packets
of 32 tones at 8 x 4, chain mask 0xFF and LLR_SCALE 256. Every tone has
column 2 equal to column 0, with i.i.d. entries of RMS 1/16, and the odd
tones are scaled by 12 and clipped to full scale. Each packet draws its
bits per symbol from 2 to 8 and its SNR uniformly from 0 to 40 dB, which
sets one noise variance for every chain, and its samples are clipped to
full scale like the estimates. Every tone is flagged and none is floored.
The table gives the error of the symbols of streams 1 and 3 on the
full-scale tones against the float64 MMSE symbol, median and worst in dB,
when the model runs up to the named stage and the rest is computed in
float64.

======== ======= ============= ============= ============= ============= =============
SNR      Symbols P             R             Weights       Equalizer     Float MSE
======== ======= ============= ============= ============= ============= =============
0-10 dB  2,592   -92.7 / -84.5 -92.5 / -82.5 -84.3 / -71.3 -54.1 / -40.9 -9.9 / 0.8
10-20 dB 2,688   -92.4 / -84.0 -86.4 / -67.0 -81.7 / -67.0 -52.2 / -39.8 -19.6 / -9.9
20-30 dB 2,144   -92.5 / -84.0 -68.5 / -47.7 -68.4 / -47.9 -59.0 / -40.5 -29.7 / -18.4
30-35 dB 800     -92.8 / -83.9 -52.5 / -38.3 -52.5 / -38.3 -52.5 / -38.3 -37.1 / -29.6
35-40 dB 1,376   -92.5 / -85.1 -43.1 / -25.9 -43.1 / -25.9 -43.1 / -25.9 -42.1 / -34.8
======== ======= ============= ============= ============= ============= =============

The table was measured with one weight shift per tone and a gain code
with 7 fraction bits. The precision is
lost in the inversion path and the R word. The 24-bit blocks of P, the
14-bit weights and the equalizer add nothing above 30 dB, and the row shift
of each stream leaves the symbol error of streams 1 and 3 unchanged in the
draw of the next section (-44.8 dB mean and -28.2 dB worst on stream 1).
Below 30 dB the equalizer's own rounding, mostly that of the 7-bit gain
fraction, dominates in the table. Above 35 dB
the median error lies at the median float MSE, and the worst lies 9 dB
above the largest float MSE. Widening only the path does not remove the
error. On one full-scale tone whose stream 3 has a SINR of 41.8 dB and an
error of -39.3 dB, a 32-bit path with the 24-bit R word gives -44.0 dB, and
only a 32-bit R word as well gives -84.6 dB.

Near a decision boundary such an error moves an LLR by more than the 1 LSB
that the bound allows, whatever the derate, so the LLRs of flagged tones
are computed with rho * LLR_SCALE / 256 limited to a ceiling
(:doc:`arith_back`, LLR scale). The table counts the LLRs over the bound
in the sweep (185,984 LLRs) for each ceiling.

============== ======= ============= ==============
Ceiling        dB      ILL_DERATE 64 ILL_DERATE 255
============== ======= ============= ==============
None                   10            140
256            24.1    0             0
128            21.1    0             0
64 (chosen)    18.1    0             0
32             15.1    0             0
============== ======= ============= ==============

Every ceiling of the table clears these 300 packets, so 10,000 further
packets decided the value, 2,000 drawn as above and 8,000 with the SNR
drawn from 30 to 40 dB (6,456,064 LLRs). Without a ceiling 1,372 of their
LLRs are over the bound at ILL_DERATE 64 and 15,984 at 255. A ceiling of
128 leaves 2 over at each, and 64 leaves none. The smallest ceiling that
any of the 10,300 packets needs is 18.8 dB, 0.7 dB above the chosen one.

Soft bits beside a near-collinear pair
--------------------------------------

When column 2 is a copy of column 0 turned by a random phase and scaled by
0.7, and clipping at full scale breaks the copy, the condition estimate
stays below PIVOT_LIMIT on part of the full-scale tones. Those tones are
not flagged, so neither ILL_DERATE nor the lower ceiling of flagged tones
applies to them, and their streams 1 and 3 reach SINRs of 37 to 46 dB. The
pair's weights are far larger than those of streams 1 and 3. Under one
weight shift per tone those streams kept about 9 bits, and their symbols
carried an error large enough to move an LLR near a decision boundary by
several LSB. Each stream keeps 14 bits under its own row shift
(:doc:`arith_wgen`, Weights), and the mean error of the symbols of streams
1 and 3 at float SINRs of 30 dB and more falls from -61.9 dB to -74.9 dB.

The figures come from ``python3 dv/model/probe_collinear.py``, which runs
the model alone. It draws recompute packets of 32 tones at 8 x 4 with RU 0
on tones 0 to 31 and 4 streams, entries of RMS 1/16, and the odd tones
scaled by 12 and clipped to full scale. Each case of 16 packets takes the
next bits per symbol from 2 to 8, and each packet draws its SNR from the
range, which sets one noise variance for every chain. Every LLR of a tone
with reason 0 or 1 is checked against the bound of the accuracy targets.
The column "One shift" was measured with the same command before the row
shift and the ceiling of every tone's LLR scale were added.

========================================== ======================================== ======= ============== ==============
Draw                                       Options                                  LLRs    One shift      Now
========================================== ======================================== ======= ============== ==============
Turned copy, 35 to 40 dB, 512 packets      (none)                                   315,392 28, 14.43 LSB  0
Turned copy, 20 to 40 dB, 752 packets      ``--packets 752 --snr 20 40 --seed       471,040 13, 4.26 LSB   0
                                           derate --ill-derate 0xFF``
Equal columns, 0 to 40 dB, 304 packets     ``--draw equal --packets 304 --snr 0 40  184,320 0              0
                                           --seed equal``
``probe_equal_full_*``, three cases        ``--cases`` and the three names          162,816 0              0
========================================== ======================================== ======= ============== ==============

Each count is the number of LLRs over the bound with the largest excess.
The second draw also gives no LLR over the bound with ``--ill-derate``
0x40 (the reset value), 0xE1 and 0xF0, so every ILL_DERATE setting keeps
the flagged tones of these draws within the bound.

The row shift does not reach the steps of the equalized symbol and of the
demapper. Near a boundary an error d of the symbol moves the LLR by about
4 a d rho llr_scale / 256, which is about 1.9 LSB per Q12 step of x_k at
41 dB with 6 bits per symbol and the reset LLR_SCALE. The demapper's
distance u, with 10 fraction bits in units of a, has the same kind of
limit. One step of u moves such an LLR by 4 a^2 rho llr_scale / 2^18,
which is 9 LSB for 3 bits per symbol at 41 dB. The ceiling that every tone
takes from its bits per symbol (:doc:`arith_back`, LLR scale) keeps both
steps within the 1 LSB allowance, and no LLR of the draws is over the
bound for this cause.

``make test`` runs these cases through the RTL with the soft-bit probe:

=================================== ==========================================================
Case                                Packets
=================================== ==========================================================
``probe_collinear_tone_8x4``        One packet with 3 bits per symbol at noise m = 185, e = 6,
                                    whose tone 31 is the unflagged tone with an LLR of -27
                                    where the float LLR is -3.00 under one shift per tone
``probe_collinear_2bit_aspen_8x4``  16 packets at 35 to 40 dB, 2 bits per symbol
``probe_collinear_3bit_beech_8x4``  16 packets at 35 to 40 dB, 3 bits per symbol
``probe_collinear_4bit_cherry_8x4`` 16 packets at 35 to 40 dB, 4 bits per symbol
``probe_collinear_6bit_elm_8x4``    16 packets at 35 to 40 dB, 6 bits per symbol
``probe_collinear_8bit_willow_8x4`` 16 packets at 35 to 40 dB, 8 bits per symbol
``probe_collinear_derate_max_8x4``  16 packets at 20 to 40 dB, ILL_DERATE 0xFF, 2 to 8 bits
=================================== ==========================================================

In the model none of their 57,728 LLRs is over the bound
(``python3 dv/model/probe_collinear.py --cases`` and the seven names).
Under one shift per tone five of the seven cases have 1 or 2 LLRs over it.
The RTL gives every LLR of the seven cases bit for bit, and the soft-bit
probe after each case finds none over the bound (``make test``).

Measured on the RTL
-------------------

``make accuracy`` runs the same 20,000 channels through the 8x4 RTL on two
jobs and measures the dumps with ``accuracy.py --dumps``. The test suite
compares the RTL with the model bit for bit on the 25 accuracy cases at 64
tones each.

On this tree each of the 25 cases of ``make accuracy`` passed against the
model's expected files, so the RTL gives the figures of the table above.
Up to condition number 100 the symbol error was at most -48.6 dB and the
SINR error at most 0.04 dB, every tone of the 1,000 and 10,000 bins was
flagged, and none of the 480,000 LLRs lay above the bound.
