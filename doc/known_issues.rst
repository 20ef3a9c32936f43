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
     - Not shown for the whole design. Before placement ``lgm_csr``,
       ``lgm_seq``, ``lgm_wbuf`` (64 tones), ``lgm_gram`` (2 chains),
       ``lgm_wgen`` (2 chains), ``lgm_track`` (2 chains) and ``lgm_demap``
       meet the period (:doc:`timing`). ``lgm_ingest`` measured -205 ps in
       the first stage of its whitening setup. That stage is now split in
       two, but the unit has not been timed again. ``lgm_inv4`` has no
       figure, because its synthesis was stopped after about 90 minutes of
       technology mapping, so the split of both operands in the three-stage
       ``lgm_cmul`` is tested bit for bit but not timed. ``lgm_eq`` met the
       period (38 ps) before its product sums were split into a low and a
       high tree, and has not been timed since. ``lgm_gram`` at 8 chains has
       not been timed.
   * - Full-design synthesis
     - ``make synth`` has not been run. It needs about 14 GB of free memory
       and several hours, and the host had neither to spare while the units
       were timed.
   * - Layout
     - Only ``lgm_wbuf`` (1,024 tones) has been through the flow, once. It
       stopped at clock tree synthesis with setup at -415 ps and hold
       repair out of buffers on 11,117 endpoints (:doc:`timing`). The macro
       address and controls must be registered next to the macros, the core
       made smaller and the port delays referred to the clock tree's
       insertion delay. No other unit has been laid out.
   * - Gate-level checks
     - ``make netlist-reset`` (reset from X in Icarus Verilog) and
       ``make netlist-test`` (one top-level case on the netlist) have no
       result, because the synthesis of the small build was stopped after
       57 minutes. The top-level testbench has no model case at the small
       build of 16 tones, so ``netlist-test`` uses the 2x2 build at 4,096
       tones, and a netlist run checks only the output streams and counters.
   * - Bank exclusivity proof depth
     - ``bank_read_write`` is proved for every reachable state of
       ``lgm_wbuf``, but ``bank_one_access`` and ``bank_build_alone`` on the
       sequencer with the weight store are bounded at 40 cycles, short of
       two whole 16-tone packets and a bank swap (about 70 cycles). The
       recovery, erasure and latency proofs stay bounded at 80, 26 and 40
       cycles (:doc:`formal`).
   * - Adds wider than 32 bits
     - ``lgm_gram`` keeps its Gram sums at full width, so its chain adder
       tree adds 34 to 36 bits per stage, the loading 39, the loaded
       diagonal 43, the block rounding 43 and the diagonal compares 42.
       The ingest setup compares 38-bit noise values. The three-stage
       ``lgm_cmul`` adds 40 and 41 bits in its last stage, and the stream
       path of ``lgm_wgen`` has one 36-bit add and one 41-bit subtraction.
       Each met timing where it was timed, but they break the budget of one
       32-bit add per stage.

Features not complete
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Reference model
     - The model does not model flush, soft reset or the data idle
       timeout, because they depend on cycle timing. Directed top-level
       tests cover them, and the random seeds leave them out. It does not
       predict the saturation, FIFO stall and bank-read-invalid counters,
       nor the ill-conditioned and invalid-inversion counters after an
       aborted long-delay build.
   * - Flush in the proofs
     - The proof harness leaves the sequencer's flush line to ingest
       unconnected, so closing a taken estimate job on a flush is tested by
       the sequencer's own testbench and the top-level flush tests only.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - RU table write in the cycle a job is taken
     - The sequencer learns of an RU table write one cycle after the APB
       write completes. A reuse packet whose estimate job ingest takes in
       exactly that cycle is still bound to the stale bank. This comes from
       reading the design, and no test reaches it.
   * - Detector job completion
     - The detector chapter defines a job as complete when every sample was
       taken at its last beat, but also calls every job closed by a dummy
       last beat incomplete. The RTL follows the first rule. The top-level
       model treats an estimate closed by the next tag before its tone count
       as incomplete even when every sample was taken. No test reaches the
       difference at the top level.
   * - Demapper area
     - ``lgm_demap`` is 204,356 cells before placement (212,313 before its
       saturation rework), too large for one layout run. The 48 exact 12x22
       LLR products dominate, and a smaller form needs a new LLR rule in the
       model, the arithmetic chapter and the expected files, checked by
       ``make accuracy``.
   * - Sequencer layout margin
     - ``lgm_seq`` is 58,926 cells after the floorplan step, 1.8 % under
       the 60,000 cells of one layout run, so placement buffering can take
       it over.
   * - Flop count
     - ``lgm_inv4`` keeps 10,680 flop bits of delay lines (40,788 before
       the shared register-file RAMs). The lines inside ``lgm_inv2``, the
       five-stage lines and the tails of D and A^-1 stay in flops.
   * - Mutants
     - Survivors m06 and m18 are waived with reasons in
       ``dv/mutants/waivers.txt``, and m03 and m23 are proved equivalent by
       ``dv/mutants/prove_equivalent.py``.
   * - Estimate beats of a waiting packet
     - Ingest holds the first estimate beat of an accepted packet until
       the sequencer presents its job, so the estimate stream waits while
       that packet waits for a free bank. This is intended, and the data
       of earlier packets still drains.
   * - Sequencer unit test sizes
     - The sequencer's own testbench does not run at the small build of
       16 tones and 2 streams, where the proofs run. Its flush and RU table
       tests have also been run at full size on one seed, outside CI.

Fixed
-----

These faults were listed here before and are now fixed, each with the test
that fails without the fix.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Fix and test
   * - Flush of a packet whose upstream stops
     - A flush now closes every open packet by itself (interface
       specification, Flush). Sequencer tests ``flush_est_stop``,
       ``flush_est_stop_long`` and ``flush_no_data``; top-level ``flush`` at
       2x2 and 8x4.
   * - RU table generation wrap
     - A write to an RU table makes every bank built under it stale for
       good, and a reuse job presented but not yet taken is taken back when
       its bank turns stale. Sequencer tests ``ru_write_256`` and
       ``ru_write_in_window``; top-level cases ``ru_write_same_value`` and
       ``ru_write_in_window`` (2x2 and 8x4).
   * - Weight rule exception
     - A weight part that would round to exactly -1/2 is set to the next
       code down, so every weight set meets the bit rule (weight generator
       chapter). Weight generator test case ``below_half``.
   * - Trip after a short-delay handover
     - A tripped packet now waits until its bank is readable before its
       erasures are admitted, so its tones leave with reason 8. Sequencer
       test ``short_handover_trip``; top-level case
       ``short_delay_trip_after_handover_6_tones``.
   * - Timing breaches in the datapath
     - The three-stage ``lgm_cmul`` splits both operands, the adder trees of
       ``lgm_wgen`` add at most 32 bits per stage and its weight scale search
       takes two stages, and ``lgm_track`` gives its 18x18 multiplies two
       stages. Each is bit-exact in its unit test and at the top level.
   * - Mutant build errors
     - A mutant is killed only when its test builds and then fails, and a
       test that does not build or times out fails the mutant run.
   * - Unit references
     - The detector, inversion and weight generator tests compare every
       output word with the model's own arithmetic.

