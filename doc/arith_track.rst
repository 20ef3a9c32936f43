Channel-change detector arithmetic
==================================

``lgm_track`` decides whether a reuse packet may keep the weights of the
live bank. It compares the packet's channel estimates with reference
samples of the packet that filled the bank, over 64 sampled tones, and
returns a verdict with the correction 1/alpha that the equalizer applies.
The detector takes one tap beat per clock and never stalls. Its measure of
channel change is the correlation coefficient between the channel
matrices of two packets, as in "Low-Power Dynamic MIMO Detection for a
4x4 MIMO-OFDM Receiver", section 4.1, with gain and noise windows added
because a per-packet phase or gain step leaves that coefficient at one.

This page gives the exact integer algorithm. A model that follows it
reproduces every verdict bit for bit.

Jobs and samples
----------------

The tap carries every consumed estimate beat and every dummy slot of
``RoleCompute``, ``RoleStoreH`` and ``RoleDetect`` jobs. A job starts with
the first tap beat after reset, soft reset or a beat with ``eoj = 1``, and
ends with its ``eoj`` beat. Every slot of a job carries the same tone
count N, role, bank, ``detect`` bit, ``detect_bank``, context and noise
variances.

A job captures when its role is ``RoleCompute`` or ``RoleStoreH``, into the
reference of ``bank``. A job detects when its role is not ``RoleDrop`` and
either its ``detect`` bit is set or its role is ``RoleDetect``. It then
compares against the reference of ``detect_bank`` when ``detect`` is set,
and of ``bank`` otherwise. A job can do both, for example the last packet
of a short-delay window, which computes into the free bank while it is
checked against the live bank. The two banks must then differ.

The job samples the tones ``t_j = j * stride`` for ``j = 0 .. S - 1``, with

* ``stride = N >> 6`` and ``S = 64`` when ``N >= 64``,
* ``stride = 1`` and ``S = N`` when ``N < 64``.

Every sampled tone is below N. Beats are taken in order with a sample
pointer ``j`` (0 at the job start) and an ``incomplete`` flag (clear at the
job start). For each beat with ``dummy = 0``, while ``incomplete`` is clear
and ``j < S``:

* A beat with tone index equal to ``t_j`` is sample j, and ``j`` increments.
* A beat with tone index above ``t_j`` sets ``incomplete``, and the job
  takes no further samples.
* A beat with a lower tone index is ignored.

A job is complete when, at its ``eoj`` beat, ``incomplete`` is clear and
``j = S``. Only the samples decide. A job whose every sampled tone was
taken is complete even when a dummy ``eoj`` slot closes it before its
tone count, for example a packet closed by the next packet's tag after
tone ``t_(S-1)``. A job with a missing or misplaced sampled tone, or one
closed before its last sample, is incomplete.

Reference capture
-----------------

Each bank has its own reference RAM of 64 entries (``lgm_ram_1r1w``, one
entry holds the ``NUM_CHAINS x NUM_STREAMS`` active H entries, 1,024 bits
at 8 x 4). Sample j of a capturing job is written to entry j of its bank's
RAM exactly as tapped (masked raw H, with the columns outside the tone's RU
zero). The bank's reference becomes invalid
at the first beat of such a job and valid at its ``eoj`` beat only if the
job is complete. ``rst_ni`` and soft reset make
both references invalid. A reuse packet binds only to a bank with its own
tone count, chain mask and RU table select (:doc:`interface`, Weight
policy), so the capture and the detecting job mask the same columns and
count the same chains.

A detecting job reads entry j of its reference bank's RAM for its sample
j. The job is ``ok`` when it is complete and its reference bank was valid
before its ``eoj`` beat.

Sums
----

For a detecting job, the sums run over its samples j and the active
entries ``r < NUM_CHAINS``, ``s < NUM_STREAMS`` (masked chains and the
stream columns outside the tone's RU arrive as zero). With ``a = h_ref`` and ``b = h_new`` as signed 16-bit integers,

* ``C_re = sum(b_i a_i + b_q a_q)``
* ``C_im = sum(b_q a_i - b_i a_q)``
* ``E_ref = sum(a_i^2 + a_q^2)``
* ``E_new = sum(b_i^2 + b_q^2)``

so ``C = sum(conj(h_ref) h_new)`` in units of 2^-30. Each product is 33
bits, a sample's sum over 32 entries 38 bits and a job's sum over 64
samples 44 bits, so every sum is exact and none can overflow.

The detector also keeps ``C_re``, ``C_im`` and ``E_ref`` for each cell
``(s, b)`` of stream column ``s < NUM_STREAMS`` and band ``b = floor(4 j / S)``
(0 to 3), with S the job's sample count (Jobs and samples). A cell's sums run
over the entries of its stream column and the samples of its band, so the job
sums are the sums over its cells. A cell whose stream is not built, or whose
band holds no sample, has zero sums. ``S_a`` counts the samples in which some
entry of ``h_ref`` or ``h_new`` is nonzero.

Floats
------

The verdict works on an unsigned float ``(z, e, m)`` with a zero flag z, a
10-bit signed exponent e and an 18-bit mantissa m, value ``m * 2^e``. A
nonzero float has ``2^17 <= m < 2^18``. ``bitlen(x)`` is the number of
significant bits of ``x >= 0`` (0 for zero).

``F(x, e0)`` converts an integer ``x >= 0`` times ``2^e0``:

* ``x = 0`` gives ``(1, 0, 0)``.
* Otherwise ``n = bitlen(x)``, and ``F = (0, e0 + n - 18, x >> (n - 18))``
  when ``n >= 18``, ``(0, e0 - (18 - n), x << (18 - n))`` when ``n < 18``.
  The right shift truncates.

``X * Y = F(X.m * Y.m, X.e + Y.e)`` with the zero flag ``X.z or Y.z``
(the 36-bit product is truncated back to 18 bits).

Every exponent that the verdict forms lies between -120 and 80, so the
10-bit exponent adders cannot overflow and need no saturation.

``X < Y`` is true when X is zero and Y is not. Otherwise it is false when Y
is zero, and for two nonzero floats it compares the exponents first and
the mantissas when the exponents are equal.

Verdict
-------

The steps below use the job's sums and four inputs taken at its first
beat: the windows of its context (``seq_all_ctx_cfg_i[ctx]``: CORR_THRESH,
GAIN_WINDOW and SNR_WINDOW), the packet's effective noise variances from
the tap, and the reference bank's tag (``noise_eff`` and ``chain_mask``).
Chain r takes part when bit r of that tag's chain mask is set and
``r < NUM_CHAINS``.

1. Block-normalize C. With ``sb(x) = bitlen(x)`` for ``x >= 0`` and
   ``bitlen(-x - 1)`` for ``x < 0``, ``k = max(sb(C_re), sb(C_im)) - 17``.
   ``c_re = C_re >>> k`` and ``c_im = C_im >>> k`` (floor) when
   ``k >= 0``, else both are shifted left by ``-k``. Both fit in 18 bits.
2. ``B = F(c_re^2 + c_im^2, 2k)`` (``|c|^2``), ``A = F(E_ref, 0)``,
   ``N = F(E_new, 0)``, ``A2 = A * A``, ``AN = A * N``.
3. Windows as floats: ``T = F(CORR_THRESH, -16)``,
   ``Gmin = F(GAIN_WINDOW[15:0], -12)``, ``Gmax = F(GAIN_WINDOW[31:16], -12)``,
   ``W = F(SNR_WINDOW, -12)``.
   Noise variance ``(m, e)`` as a float: ``F(m, -8 - 2e)``.
4. Correlation test: trip when ``B < T * AN``.
5. Gain test: trip when ``B < Gmin * A2`` or ``Gmax * A2 < B``.
6. Noise test, for each taking-part chain with packet variance ``n`` and
   bank variance ``n_ref``: trip when ``n_ref * (W * B) < n * A2`` (the
   noise rose by more than W relative to ``|alpha|^2 n_ref``) or when
   ``n * (W * A2) < n_ref * B`` (it fell by more than W).
7. Residual test, from the sums cut under one shift
   ``kr = max(0, max(bitlen(E_ref), bitlen(E_new)) - 28)``:

   * ``ra = E_ref >> kr``, ``rb = E_new >> kr``, ``xr = C_re >>> kr`` and
     ``xi = C_im >>> kr`` (floor).
   * ``D = ra * rb - xr^2 - xi^2``, exactly.
   * ``N_c`` is the number of taking-part chains, and
     ``nmin = min(m << (30 - 2e))`` over them, with ``(m, e)`` the packet's
     noise variance of chain r.
   * ``Q = (A * F(S_a N_c, 0)) * F(nmin, -38)``. Q is zero when no chain
     takes part, when nmin is zero or when ``S_a`` is zero.
   * ``Rj = F(D, 2 kr - 24 - j)`` for ``j = 0 .. 6``, each the same
     mantissa under its own exponent.
   * Trip when ``D > 0`` and ``Q < R6``.

8. Cell test, for each cell c with the job's sums and the cell's sums cut
   under one shift ``kc = max(0, max(bitlen(E_ref), sb(C_re), sb(C_im),
   sb(C_re,c), sb(C_im,c) over every cell) - 17)``:

   * ``a = E_ref >> kc``, ``a_c = E_ref,c >> kc``, ``c_re = C_re >>> kc``,
     ``c_im = C_im >>> kc``, ``g_re = C_re,c >>> kc`` and
     ``g_im = C_im,c >>> kc`` (floor). Each fits 18 signed bits.
   * ``u_re = g_re a - c_re a_c`` and ``u_im = g_im a - c_im a_c``, exactly.
   * ``ku = max(sb(u_re), sb(u_im)) - 17``, and ``u_re``, ``u_im`` are
     shifted right by ``ku`` (floor) when ``ku >= 0`` and left by ``-ku``
     otherwise, as C in step 1.
   * ``X_c = F(u_re^2 + u_im^2, 2 ku + 4 kc)`` and
     ``Y_c = (Q * A) * F(E_ref,c, 25)``, where ``Q * A`` is formed once for
     the job.
   * Trip when ``Y_c < X_c`` for any cell.

9. The verdict trips when the job is not ``ok``, when C is zero, when
   ``E_ref`` is zero, or when any of the tests above trips.

The first three tests are the divisions ``|c|^2 < T E_ref E_new``,
``|alpha|^2 = |c|^2 / E_ref^2`` outside ``[gain_min, gain_max]`` and
``n / (|alpha|^2 n_ref)`` outside ``[1/W, W]``, multiplied out so that no
division is needed.

The residual test measures the power of the new estimates that the
correction cannot restore, ``R = E_new - |C|^2 / E_ref``, in the units of
the noise, ``rho = R / (S_a N_c n_min)``. Here ``n_min = nmin 2^-38`` is the
smallest noise variance of the taking-part chains, which is what
``F(nmin, -38)`` holds. ``D 2^(2 kr)`` is about ``R E_ref`` with R in the
sums' unit of 2^-30, so ``Rj <= Q`` exactly when ``rho <= 2^(j - 6)``
(up to the truncations of the floats). The verdict trips when rho is
above 1, that is, when the part of the new channel that the correction
cannot follow carries more than the noise power per sampled tone and
chain. A reuse packet that passes is derated for its rho (Derate below),
which counts the residual as interference.

The cell test finds a change that one gain cannot follow but that is
too weak for the residual test, such as a gain step on one stream or on
part of the band at a low SNR. ``alpha_c = C_c / E_ref,c`` is the gain that
fits cell c alone, and ``E_ref,c |alpha_c - alpha|^2`` is the part of R that
such a gain would remove. The test trips when that part exceeds
``S_a N_c n_min / 32`` in any cell, because a gain error of a stream or a
band is a bias of its symbols that no derate of the SINR can cover.
``X_c`` is ``|C_c E_ref - C E_ref,c|^2`` and ``Y_c`` is the limit times
``E_ref,c E_ref^2``, so the test needs no division. Estimation errors of
variance e per entry are independent from cell to cell and leave about
``2 e`` in each cell's part, against ``2 e N_s S_a N_c`` in R, so the cell
test passes them where a cell of a changed stream or band trips.

The limit scales the smallest variance, not the mean, because the MMSE
weights lean on the quietest chain. A change on that chain is demapped
against its own noise, so a limit built from the noisier chains would let
it through.

Independent estimation errors of variance ``e`` per entry in the two
estimates leave about ``2 e N_s`` in rho's numerator for each sampled tone
and chain, ``N_s`` being the stream columns of the tone's RU. With errors
of ``n_min / 16``, rho is about 0.5 at four streams, so such packets are
reused and derated by 1.8 dB (bin ``j = 5``) or 3 dB (``j = 6``). Errors of
``n_min / 8`` at four streams reach the limit. A slow drift of the channel
that leaves rho between 1 and 2 is not covered by the derate 1 / (1 + rho),
because part of it lies along the channel's own columns, so the limit is
kept at 1. The rounding of both
estimates leaves about ``(1 + |alpha|^2) / 6`` LSB^2 for each entry, so a
packet whose smallest effective variance is below about ``N_s / 6`` LSB^2
trips on its rounding alone, for example with every noise register at zero
and a noise floor that low (:doc:`arith_front`, Noise whitening). The tap zeroes every stream column at
or above the tone's RU stream count (:doc:`arith_front`, Masking), so values
in columns that the RU does not use never enter the sums, and a sampled tone
outside every RU is not counted in ``S_a``.

``R E_ref`` cancels by up to 29 bits against ``E_ref E_new``, which is why
it is formed from integers and not from floats. The cut values fit
``ra, rb < 2^28`` and ``-2^28 <= xr, xi < 2^28``. Because of the floor, D
can be slightly negative, and a negative or zero D never trips. An
unchanged channel gives D = 0. ``nmin`` is below 2^38 and ``S_a N_c`` is
at most 512.

Correction
----------

When the verdict does not trip, the correction is
``1/alpha = conj(c) E_ref / |c|^2`` as complex Q14 (one is 16384):

1. ``r = recip(B.m)`` with ``lgm_recip`` at ``IW = 18``, ``OW = 18``,
   ``SEEDW = 10`` (:doc:`arith_common`), so ``1/B`` is about
   ``r * 2^(-35 - B.e)``.
2. ``G = F(A.m * r, A.e - B.e - 35)``.
3. ``q = k + G.e + 14``, ``p_i = c_re * G.m`` and ``p_q = -(c_im * G.m)``.
4. Each of ``p_i`` and ``p_q`` is scaled by ``2^q``: for ``q >= 0`` it is
   shifted left by ``min(q, 17)``. For ``q < 0`` it is rounded half up,
   ``(p + 2^(n-1)) >>> n`` with ``n = min(-q, 40)``.
5. Each result is saturated to -32768 .. 32767 and becomes
   ``corr.i`` and ``corr.q``.

A saturation in step 5 pulses ``events.sat[UnitTrack]`` with the verdict.
A tripped verdict carries ``corr = 16384 + 0j`` and never reports a
saturation, because its correction is not used.

Derate
------

A reuse packet that passes keeps the SINR of the bank's weights, although
its own SINR is lower by ``|alpha|^2``, by any rise of its noise and by the
residual that the correction cannot restore. The
verdict therefore also carries a derate d, an unsigned integer from 0 to
256 in units of 2^-8 (256 is one), which the equalizer applies to the SINR
of every tone that uses the correction (:doc:`arith_back`, SINR derate).
It is formed from the verdict's floats B and A2, the noise variances
``n`` (packet) and ``n_ref`` (bank) of each taking-part chain r, as floats
``F(m, -8 - 2e)``, and the residual compares of step 7:

1. ``u_r = n_ref * B`` and ``t_r = n * A2`` (float products).
2. The chain's derate ``d_r`` is 256 when ``t_r`` is zero, and otherwise 0
   when ``u_r`` is zero. Otherwise ``rr = recip(t_r.m)`` with ``lgm_recip``
   at ``IW = 18``, ``OW = 18``, ``SEEDW = 10``, the same unit parameters as
   the correction, ``Z = F(u_r.m * rr, u_r.e - t_r.e - 35)`` and
   ``d_r = min(256, floor(Z.m * 2^(Z.e + 8)))``, where a negative
   ``Z.e + 8`` is a right shift that truncates and a zero Z gives 0.
3. ``d_n`` is the smallest ``d_r`` over the taking-part chains, and 256 when
   no chain takes part.
4. The residual derate ``d_x`` is 256 when ``D <= 0`` or Q is zero.
   Otherwise it is taken from the smallest j for which ``Rj <= Q``
   (Verdict, step 7):

   ===== ===== ===== ===== ===== ===== ===== =====
   j     0     1     2     3     4     5     6
   ===== ===== ===== ===== ===== ===== ===== =====
   d_x   252   248   240   227   204   170   128
   ===== ===== ===== ===== ===== ===== ===== =====

   Each entry is ``floor(256 / (1 + 2^(j - 6)))``, the SINR factor of an
   interference of ``2^(j - 6)`` times the noise, the upper end of rho's
   bin.
5. ``d = floor(d_n * d_x / 256)``.

So ``d_r`` is about ``256 min(1, |alpha|^2 n_ref / n)`` and d is about
``d_n / (1 + rho)``, rounded down by the bins of rho. An unchanged channel
with identical estimates has D = 0 and ``d_x = 256``, and can give 255
instead of 256, because B is formed from the truncated
c, and the derate then lowers the SINR by about 0.02 dB. A tripped verdict
carries d = 256. The sequencer keeps d beside the correction in the
packet's context, so d reaches exactly the tones that the correction
reaches, and every other tone (compute-now packets and tripped reuse
packets) has d = 256.

Because ``rr`` lies between 2^17 and 2^18 - 1, ``u_r.m * rr`` lies
between 2^34 and 2^36 - 1, and step 2 is the same as
``d_r = min(256, floor(u_r.m * rr / 2^s))`` with
``s = t_r.e - u_r.e + 27``. That is 256 for every ``s`` up to 26 and 0 for
every ``s`` from 36. The hardware evaluates this form.

Because the noise test trips when ``n * A2`` exceeds ``n_ref * (W * B)``, a
verdict that passes has ``d_n`` of at least about 256 / W, which is 16 at the
largest SNR_WINDOW, so the zero results of step 2 do not occur with the
windows that a passing verdict needs.

Timing
------

The verdict of a detecting job is on ``track_seq_verdict_valid_o``
for one cycle, exactly V = 33 cycles (``TrackLatency``) after the cycle in
which its ``eoj`` beat is on ``ingest_track_valid_i``, with ``events.trip`` in the same
cycle when it trips. The verdict carries the tag of the job's ``eoj``
beat, and its trip, correction and derate are valid in that same cycle.
The lag does not depend on the tone count, because the pipeline
takes one beat per clock and sampling adds no cycles. A short packet (N
below 64) also has its verdict 33 cycles after its last beat is on the
tap. Ingest puts a beat on the tap ``IngestTapLatency`` (2) cycles after it
consumes it (:doc:`arith_front`), so a verdict leaves 35 cycles after the
``eoj`` slot of its job is consumed.
Jobs that do not detect give no verdict.

The windows, noise variances and bank tag of a detecting job are held in
one register from its first beat until its verdict, and so are the
verdict's floats and the last correction stage while the derate is formed.
The job sums, the cell sums and ``S_a`` are loaded at the end of a
detecting job only, and hold until the end of the next one, because the
cell test reads the cell sums one stream column per cycle. The first beat
of the next detecting job must therefore arrive after that verdict, which
the sequencer guarantees by holding a reuse packet's job until the previous
verdict is known. Jobs that do not detect may follow any job at once.

Soft reset clears the open job, both reference valid bits and every
verdict in flight, so a job cut by a soft reset gives no verdict.

Structure
---------

The detector registers its inputs before it uses them: the tap valid and
the tap, the soft reset, the windows of the tap's context and the noise
variances and chain mask of the tag of its reference bank. Every value is
therefore taken in the cycle in which the beat is on the port, and the rest
of the detector runs exactly one cycle behind its ports. The tap valid
drives most of the job state, and from the port it left too little of the
cycle. Because the soft reset passes the same register, the detector clears
one cycle after ``soft_reset_i`` rises, and a verdict can still leave in the
second cycle of a soft reset, while the sequencer is held in soft reset and
ignores it. A soft reset must therefore last at least two cycles, which
``lgm_track_ref`` checks against ``SoftResetCycles`` (4) at elaboration.

The sample pipeline holds one lane for each of the ``NUM_CHAINS x
NUM_STREAMS`` active entries. Each of the four sums is added in two trees.
The first adds each stream column over its chains in 3 levels, and the
second adds the columns in 2 levels. A tree shorter than its level count at
the 8 x 4 build is followed by delay registers, so that V is the same at
every size. The column sums of ``C_re``, ``C_im`` and ``E_ref`` leave the
first tree into the cell accumulators of their band, which a sample takes
from compares of ``4 j`` with S, 2 S and 3 S in the cycle after the tap
register. A sample counts in ``S_a`` when its ``E_ref`` or ``E_new`` is
nonzero at the output of the second tree. Like the job sums, each cell sum
is kept as a low and a high half, so that no add is wider than 28 bits,
and the halves are joined at the end of the job. The verdict builds the
noise test for the ``NUM_CHAINS`` chains only.

``lgm_track`` is built from separate modules, so that each can be laid
out alone. The lane sums (``lgm_track_sum``) are three modules.
``lgm_track_ref`` holds the input registers, the job state, the reference
RAMs and the windows, noise variances and chain mask of the detection job.
``lgm_track_lane`` forms the products of every lane and adds each stream
column over its chains. ``lgm_track_total`` holds the second tree, the job
and cell sums and ``S_a``. Every signal between the three leaves a
register, so the split adds no cycle. The new and reference samples, their
control and the soft reset come from the registers in front of the
products, and the column sums from the last register of the chain tree or
of the delay behind a shorter tree. The
verdict (``lgm_track_verdict``) is split in five. ``lgm_track_scale`` forms
B, A2, AN and the window products and starts ``recip(B.m)``,
``lgm_track_residual`` runs the residual test, ``lgm_track_cells`` runs
the cell test, ``lgm_track_decide`` runs the other tests, forms the
correction and drives the verdict, and ``lgm_track_derate`` forms ``d_n``.

``lgm_track_residual`` cuts the sums in the cycle after they enter the
verdict and splits each cut value at bit 14, so that every product is at
most 15 x 15 bits. The ten partial products (four for ``ra * rb``, three
for each square) are registered in the next cycle, four cycles of adds of
at most 32 bits join them by weight into D, and two more normalize it.
Q is formed beside D. The chain count is registered with the cut, and
``S_a N_c`` is formed and converted in the next cycle. The smallest noise
term is found by compares, each split at bit 20, in cycles 3 to 5 and is
normalized in cycle 6. The noise variances are held from the job's first
beat, so the compares can start late. Each float product takes three
cycles, so Q is registered 9 cycles after the sums enter the verdict.

Only one float of D is built, ``R0``, and the seven floats ``Rj`` are
that float with its exponent lowered by j. The seven compares of Q with
them share one 11-bit difference of the two exponents and one mantissa
compare, and compare that difference with the constant j. They are
registered 10 cycles after the sums enter the verdict. In the next cycle
the trip is taken from the compare with ``R6``, and ``d_x`` is chosen by
the first bin that passes, or set to 256 when ``D <= 0`` or Q is zero.
``lgm_track_decide`` adds the trip to the verdict 12 cycles after that
entry, with the other tests, and registers ``d_x`` beside it. That
register holds until the next detecting job, as the last correction
stage does. The residual test therefore adds no cycles.

``lgm_track_cells`` tests the four cells of one stream column per cycle,
stream s passing each of its stages s cycles after stream 0. It holds one
``lgm_track_cell_cut``, which forms the common cut, the cut job sums and
the limit product, and one ``lgm_track_cell_band`` for each quarter band,
which cuts, tests and flags the cells of its band. Because the
largest bit length of several values is the bit length of the OR of their
magnitudes, the OR of the job sums and of every built cell's ``C_re,c``
and ``C_im,c`` is registered in cycle 1, kc in cycle 2 and the job's cut
values in cycle 3. Stream s is cut in cycle 6 + s. The cut energies are
split at bit 9, so that every partial product of ``u_re`` and ``u_im`` is
18 x 9 bits. The products are registered in cycle 7 + s, the differences
of each half in cycle 8 + s and ``u_re`` and ``u_im`` in cycle 9 + s,
after one 28-bit add that joins the halves. Their length is registered in
cycle 10 + s and the normalized values in cycle 11 + s. The squares take
three cycles, as for B, and ``X_c`` is registered in cycle 15 + s.
``Q * A`` is formed from the residual test's Q in cycles 10 to 12,
``F(E_ref,c, 25)`` in cycle 12 + s and ``Y_c`` in cycles 13 + s to
15 + s. The four compares are joined into the trip in cycle 16 + s, the
last in cycle 19 at four streams. ``lgm_track_decide`` adds that trip to
the verdict register in the last cycle, so the cell test adds no cycles.

``lgm_track_derate`` takes one chain per cycle, chains 0 to 7 at every
build, through one shared reciprocal and one multiplier, starting in the
cycle after B and A2 are registered. A chain at or above ``NUM_CHAINS``
takes no part. The last chain's result gives ``d_n``, which is registered
20 cycles after the sums enter the verdict. In the last cycle
``lgm_track_decide`` multiplies ``d_n`` by ``d_x`` (9 x 9 bits), drops the
low 8 bits of the product and selects 256 for a tripped verdict, and the
verdict register takes the result. The verdict therefore takes 21 cycles
(``TrackVerdictLatency``), six more than the correction needs, and V is
33 at every build.
