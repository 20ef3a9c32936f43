Known issues
============

This is the one list of failing tests, missed targets, features that are
not complete and weaknesses found by tests, proofs or reading. Failing
tests are also named in ``dv/known_issues.txt``, which the test runners
read so that a listed failure is reported as known and does not fail CI:

.. include:: ../dv/known_issues.txt
   :literal:

Missed targets and checks not met
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing at 533 MHz
     - Not shown for the whole design. ``make synth`` at full size and
       ``make pnr`` have not been run. Before placement, ``lgm_csr``,
       ``lgm_seq``, ``lgm_wbuf`` (64 tones) and ``lgm_demap`` meet the
       period (``make units``, :doc:`timing`). ``lgm_gram``, ``lgm_ingest``,
       ``lgm_inv4``, ``lgm_wgen``, ``lgm_track`` and ``lgm_eq`` have no
       figure. The split 24-bit multiply of ``lgm_cmul`` (three stages)
       measured -8.9 ps before placement inside the inversion's block
       multiply, so it needs both operands split.
   * - Layout size
     - ``lgm_demap`` alone is about 212,000 cells before placement, so the
       full design will not fit a layout on a 24 GB host. ``make pnr`` needs
       a reduced build or a larger host.
   * - Coverage
     - See :doc:`verification`. Units and cover points below target are
       listed in ``dv/known_issues.txt`` with the prefix ``coverage/`` or
       ``cover/``.

Features not complete
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Flush of a packet whose upstream stops
     - A flush withdraws estimate jobs that ingest has not taken, but a job
       already taken still ends only at its TLAST, the next tag or a soft
       reset. A flushed packet that never receives a data beat is never
       closed, because the data idle timeout starts only once a beat is
       held. Use a soft reset in both cases.
   * - Reference model
     - The model does not model flush, soft reset or the data idle
       timeout, because they depend on cycle timing. Directed top-level
       tests cover them. It does not predict the saturation, FIFO stall and
       bank-read-invalid counters, nor the ill-conditioned and
       invalid-inversion counters after an aborted long-delay build.
   * - Proofs
     - The proofs cover ``lgm_seq`` with ``lgm_wbuf`` only. All but one are
       bounded at 20 to 80 cycles and rest on assumed answer times of the
       units around them (see :doc:`formal`).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - RU table generation
     - The 8-bit generation count of an RU table wraps, so a bank built
       before exactly 256 (or a multiple of 256) writes to its table would
       match a reuse packet again.
   * - Weight rule exception
     - A largest weight part that rounds to exactly -1/2 meets the
       magnitude rule but not the bit rule of the weight format (see
       :doc:`arith_wgen`).
   * - Adder widths
     - The adder trees of ``lgm_wgen`` add 41-bit values in one stage,
       wider than the 32-bit add per stage of the timing budget, and its
       stage 7 holds a 64-input OR and a leading-zero count. ``lgm_track``
       does its 18x18 multiplies in one stage. Their timing is not known.
   * - Flop count
     - ``lgm_inv4`` holds about 35,000 flop bits of delay lines, each below
       the 4,096-bit size at which the RAM wrappers use macros.
   * - Unit references
     - The detector unit test's reference was written by the unit's
       designer. The inversion and weight-generator unit tests compare
       with floating point. Their bit-exact behaviour is checked only at
       the top level, through the model's cases.
   * - Mutants
     - Survivors m06 and m18 are waived with reasons in
       ``dv/mutants/waivers.txt``, and m03 and m23 are proved equivalent by
       ``dv/mutants/prove_equivalent.py``. A unit test that fails to build
       is counted as a kill by ``dv/mutants/run_mutants.py`` once the
       mutant elaborates at the top, so a broken unit file list would hide
       survivors.
   * - Estimate beats of a waiting packet
     - Ingest holds the first estimate beat of an accepted packet until
       the sequencer presents its job, so the estimate stream waits while
       that packet waits for a free bank. This is intended, and the data
       of earlier packets still drains.
   * - Sequencer unit test sizes
     - The sequencer's own testbench does not run at the small build of
       16 tones and 2 streams. The proofs run at that size.
