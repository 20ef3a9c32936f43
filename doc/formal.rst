Formal proofs of the control plane
==================================

The proofs cover the part of Loge-MMSE that owns ordering, bank ownership,
erasure and progress: ``lgm_seq`` with ``lgm_wbuf`` behind it. They run at
the small size named by the specification (``NUM_CHAINS=2``,
``NUM_STREAMS=2``, ``MAX_TONES=16``, ``NUM_RUS=2``, ``WBUF_TONES=16``). The
units around the sequencer are replaced by stand-ins that obey the unit
protocols but are otherwise unconstrained, so a property holds for every
timing of ingest, the detector, the preprocessing pipeline and the
demapper that those protocols allow. Every property is written as an
immediate assertion in a checker module bound into the harness, and once
more as concurrent SVA for simulation (see `Simulation counterparts`_).

Running
-------

Run the commands from the repository root. SymbiYosys, Yosys with
``read_slang``, yices and ABC must be on the path, and Verilator for the
simulation run.

================================================ =====================================================
Command                                          Purpose
================================================ =====================================================
``python3 dv/formal/run_formal.py``              Run every proof task, two at a time, into
                                                 ``build/formal``
``python3 dv/formal/run_formal.py order erase``  Run the named tasks only
``python3 dv/formal/run_props_sim.py``           Run the sequencer unit tests with the concurrent
                                                 versions of the properties bound in
================================================ =====================================================

The runner prints one line per property with PASS or FAIL and the depth
reached (or ``proved``), ends with ``N passed, N failed`` and exits nonzero
when any property fails. A task that times out, ends undecided or stops on
a tool error counts as a failure for each of its properties. A property
that shares a task with a failing one is reported as undecided and also
counts as a failure, because a bounded run stops at the first
counterexample. The counterexample of a failing task is in
``build/formal/<task>/engine_0/trace.vcd``. Every task also takes
``--timeout`` seconds at most (900 by default).

Harness
-------

``lgm_formal_top`` instantiates ``lgm_seq`` and ``lgm_wbuf`` and drives
them from the stand-ins below. ``rst_ni`` is low in the first cycle only.
``soft_reset_i``, ``flush_i`` and ``enable_i`` are free in every cycle, so
each property is checked across soft resets of any length and flushes at
any time. A checker clears its own history in a soft-reset cycle, in the
same way as the design clears its datapath state.

===================== ==========================================================================
Interface             Stand-in
===================== ==========================================================================
``s_axis_desc``       Free descriptor words. A presented word is held until it is taken.
``s_axis_data``       Free TLAST and TUSER tone, symbol and tag. TDATA and the phase are zero.
                      A presented beat is held until it is taken.
Registers             Free configuration, RU tables and table write pulses in every cycle.
Ingest                Takes a presented job in any cycle in which it is idle or ends its
                      current job, and pulses done with any status any number of cycles later.
                      A compute job sends tone slots in increasing order into the write
                      pipeline, and its end of job (a written or dummy slot) at done. A store
                      job writes H words directly and its end of job at done.
Background build      Takes the build in any idle cycle, reads the stored bank back in tone
                      order, never in a cycle in which the write pipeline writes the same bank,
                      stops reading on abort and sends its end of job at done.
Write pipeline        Fixed latency of 3 cycles from ingest to the ``wgen_wbuf_wr_*`` port.
Detector              One verdict, with free trip and correction, for every job that carries
                      ``detect``, at any time after the job is taken.
Equalizer             Reads the bank of every tone in the cycle it leaves the sequencer.
Demapper              Returns a credit in any cycle in which a tone is outstanding.
===================== ==========================================================================

The arithmetic of the block does not appear in the harness at all, because
the stand-ins replace ingest, gram, inv4, wgen, track, eq and demap. The
remaining data storage is cut in the proof script:

* Every weight bank macro (``fakeram7_64x256``) is a black box whose read
  data is free, so the proofs see the bank control of ``lgm_wbuf`` and none
  of the stored words.
* The data FIFO keeps the register-file columns that hold the tone fields
  (tone, symbol, tag, reason, slot and last), through a model of
  ``fakeregfile_128x64`` in ``dv/formal``, because the simulation model is
  a black box to Yosys. The sample columns are cut. The order and erasure
  tasks also cut the rows above the first 128 entries, which a run shorter
  than 128 cycles cannot write. The recovery, latency and bank tasks cut
  every FIFO column, because their properties do not read the tone
  fields.

Properties
----------

================== ============================================================================
Property           Statement
================== ============================================================================
order_no_extra     No tone leaves the sequencer that was not taken as a data beat.
order_tag          The k-th taken data beat leaves as the k-th tone with the same tag.
order_index        It also keeps its tone and symbol index, or it leaves with an erasure of
                   at least the priority of ``ReasonDataIndex``.
order_last         A beat taken with TLAST leaves with ``last``.
order_packet       A tone without ``last`` is followed only by a tone of the same packet.
bank_write_state   A bank RAM is written only while the bank is WRITING.
bank_read_state    An equalizer read of a bank that is neither READY nor LIVE returns
                   ``wbuf_eq_rd_invalid_o`` high and an all-zero word two cycles later.
bank_one_access    At most one of the weight write, the H write, the equalizer read and the
                   build read-back reaches a bank in a cycle.
bank_build_alone   No compute job sends tones while a background build runs.
erase_desc_error   Every tone of a packet with a malformed descriptor leaves with
                   ``ReasonDescError``, or ``ReasonFlush`` when the packet was flushed.
erase_flush        Every tone admitted after a flush request, of a packet that was open at
                   the request or was accepted during the flush, leaves with ``ReasonFlush``.
recover_bound      The job of the packet after a malformed one is taken within 64 cycles.
latency_credit     With the demapper returning every credit 6 cycles after its tone, the
                   sequencer never runs out of credits.
latency_admit      A data tone at the head of the FIFO whose bank is bound and READY or
                   LIVE is admitted within 16 cycles.
latency_issue      An admitted tone reaches ``seq_eq_valid_o`` exactly 4 cycles later.
latency_tone       It arrives with the tone index and tag it had at the head of the FIFO.
================== ============================================================================

The order properties follow one beat chosen by the solver. The harness
counts the data beats that are taken (accepted and not reported as dropped
by ``events.data_dropped``) and the tones that leave on ``seq_eq_valid_o``,
and compares the beat whose count equals a free constant with the tone of
the same count. Because the constant is free, the check covers every beat
within the depth.

The recovery property starts its count when the packet after a malformed
one has its context, its first channel-estimate beat is presented to
ingest and a bank is free (``free_bank_valid`` in the binder), and stops it
when that packet's job is taken. A flush or a soft reset ends the count.
Inside the count the stand-ins are bounded as follows:

* Ingest takes the packet's job only once its beat is presented, and every
  earlier job at once.
* Ingest ends a job within 2 cycles, because the presented beat closes it.
* The detector answers within 4 cycles, and a background build ends
  within 4 cycles.

The latency task bounds the stand-ins in the same way for the whole run:
ingest takes every job and build at once and ends each job within 8
cycles, the detector answers within 4 cycles of the end of the job, a
build ends within 12 cycles and every credit returns 6 cycles after its
tone.

Results
-------

The table gives the result of the last run of ``run_formal.py``. A bounded
result holds for every input sequence of the stated number of cycles from
reset. ``proved`` holds for every reachable state.

================ ================================= ============ ============ ========
Task             Properties                        Engine       Depth        Result
================ ================================= ============ ============ ========
order            order_*                           abc bmc3     20           PASS
erase            erase_*                           abc bmc3     26           PASS
recover          recover_bound                     abc bmc3     80           PASS
latency          latency_*                         abc bmc3     40           PASS
bank_system      bank_* (all four)                 abc bmc3     40           PASS
bank_wbuf        bank_write_state, bank_read_state abc pdr      proved       PASS
================ ================================= ============ ============ ========

The last run of the six tasks took under four minutes with two tasks at
a time. The order, erasure, recovery and latency checks were also run
once with the bound tightened or the property inverted, and each then
produced a counterexample within the depth, so the situations they check
(a chosen TLAST beat leaving the sequencer, a tone of a malformed packet,
a flushed tone, a waiting head tone, a packet after a malformed one
waiting for its job) are reached.

``bank_wbuf`` runs ``lgm_wbuf`` alone with every input free
(``lgm_formal_wbuf_top``), so its two properties hold for any command and
access sequence. ``bank_system`` checks all four bank properties inside
the full harness, where the accesses come from the sequencer and the
stand-ins.

What the proofs leave out
-------------------------

* Depth. A bounded result covers the first 20 to 80 cycles after reset.
  At 16 tones per packet this is room for a few descriptors and one or two
  complete packets, a reuse window that opens and a build that starts, but
  not a full long-delay window with Nw of 16. The data FIFO (512 entries)
  never fills within the depth, so TREADY backpressure from a full FIFO is
  left to the unit testbench.
* Data. Samples, phases, weights and H words are not checked. The RU
  lookup fields of the equalizer job (``ru``, ``nstreams``, ``bits_m1``,
  ``ru_last``) are not checked.
* Descriptor validation. The erasure property takes the malformed
  decision from ``lgm_seq_desc``. Which descriptors are malformed is
  checked by the unit testbench.
* Timing assumptions. ``recover_bound`` and the latency properties hold
  only under the answer bounds listed above. A background build that takes
  longer, as the real one does at one tone per interval, delays the next
  packet by the remaining build time.
* Other units. The units ingest, gram, inv4, wgen, track, eq and demap
  appear only as stand-ins, and their own protocol duties are assumed, not
  proved.

Simulation counterparts
-----------------------

``dv/checkers/lgm_formal_props.sv`` (bound into ``lgm_seq``) and
``dv/checkers/lgm_formal_wbuf_props.sv`` (bound into ``lgm_wbuf``) state the
same properties as concurrent SVA. In simulation the order properties
follow every beat through a queue instead of one chosen beat. The
properties that need bounded stand-ins are stated in the form that holds
for any environment: ``latency_admit`` requires admission in the same
cycle once the head tone's estimates are done, its verdict is known, its
bank is readable and a credit is available, and ``recover_bound`` counts
only the cycles in which the packet after a malformed one could be bound
(earlier jobs done, a bank free, no build running). ``latency_credit`` has
no counterpart, because the testbench stalls the demapper on purpose.
``run_props_sim.py`` builds the sequencer unit testbench with both checkers
and runs all its tests on seed 1. In the last run all 19 tests passed with
no assertion failure.
