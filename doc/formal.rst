Formal proofs
=============

The proofs cover the parts of Loge-MMSE that own ordering, bank ownership,
erasure and progress. The control plane is ``lgm_seq`` with ``lgm_wbuf``
behind it, and the back end is ``lgm_eq`` followed by ``lgm_demap``.
``lgm_ingest`` is proved alone for the hold of estimate beats. They
run at the small size named by the specification (``NUM_CHAINS=2``,
``NUM_STREAMS=2``, ``MAX_TONES=16``, ``NUM_RUS=2``, ``WBUF_TONES=16``),
except for the bounded erasure task (``erase``) and the latency task
(``latency``) with their covers (see `Tone count of the bounded tasks`_).
The units around the proved ones are replaced by
stand-ins that obey the unit protocols but are otherwise unconstrained,
so a property holds for every timing of ingest, the detector, the
preprocessing pipeline and the demapper that those protocols allow. Every
property is written as an immediate assertion in a checker module bound
into the harness, and once more as concurrent SVA for simulation (see
`Simulation counterparts`_).

Harnesses
---------

Control plane
~~~~~~~~~~~~~

``lgm_formal_top`` instantiates ``lgm_seq`` and ``lgm_wbuf`` and drives
them from the stand-ins below. ``rst_ni`` is low in the first cycle only,
and ``rst_ready_ni`` of ``lgm_seq`` is tied to it.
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
``s_axis_chest``      Free TVALID and tag in every cycle, seen by the sequencer only.
Registers             Free configuration, RU tables and table write pulses in every cycle.
Ingest                Takes a presented job in any cycle in which it is idle or ends its
                      current job, and pulses done with any status any number of cycles later.
                      A compute job sends tone slots in increasing order into the write
                      pipeline, and its end of job (a written or dummy slot) at done. A store
                      job writes H words directly and its end of job at done. While
                      ``seq_ingest_flush_o`` is high it sends no tone slot. A flushed job
                      pulses done with an all-zero status at the latest in the cycle after
                      the flush is seen, or ``IngestSetupLatency`` + 1 cycles after the take
                      if that is later, as ``lgm_ingest`` does.
Background build      Takes the build in any idle cycle, reads the stored bank back in tone
                      order, never in a cycle in which the write pipeline writes the same bank,
                      stops reading on abort and sends its end of job at done.
Write pipeline        Fixed latency of 3 cycles from ingest to the ``wgen_wbuf_wr_*`` port,
                      each slot with the packet tag of its job or build.
Detector              One verdict, with free trip and correction, for every job that carries
                      ``detect``, at any time after the job is taken.
Equalizer             Reads the bank of every tone in the cycle it leaves the sequencer.
Demapper              Returns a credit in any cycle in which a tone is outstanding.
===================== ==========================================================================


The arithmetic of the block does not appear in this harness, because the
stand-ins replace ingest, gram, inv4, wgen, track, eq and demap. The
remaining data storage is cut in the proof script:

* Every weight bank macro (``fakeram7_64x256``) is a black box whose read
  data is free, so the proofs see the bank control of ``lgm_wbuf`` and none
  of the stored words.
* The erasure task keeps the register-file columns of the data FIFO that
  hold the tone fields (tone, symbol, tag, reason, slot and last), through
  a model of ``fakeregfile_128x64`` in ``dv/formal``, because the
  simulation model is a black box to Yosys. The model stores the lower 64
  rows of each macro and returns a free word from the upper rows, which
  a run of up to 64 cycles never writes. The sample columns and the rows
  above the first 128 entries are cut. The progress task and its cover
  keep only the column that holds the slot and last of each entry, through
  the same model, because admission reads the slot of the head tone. The
  other tasks cut every FIFO column.
* The erasure, latency and progress tasks and their covers cut the RU
  table checks of ``lgm_seq_desc`` and the RU lookup of ``lgm_seq_issue``. Any descriptor
  can then be malformed for its RU table, and any tone can carry
  ``ReasonNoRu``. No property of these tasks reads the RU fields, and this
  removes the comparators over the 16 table entries from the model.
* The drop tasks cut the whole data FIFO, the RU table checks and the RU
  lookup, because no drop property reads a FIFO entry or an RU field.
* The order task also cuts the context registers of ``lgm_seq``
  (``ctx_q``, ``snap_q``, ``tables_q``, ``credit_q``) and the bank states, so the open
  packet, its tag, tone count and malformed mark, the admission of the
  head tone and the reason merged into it are free in every cycle. The
  order proof therefore holds for every framing and admission decision
  that the context logic could make.

Back end
~~~~~~~~

``lgm_formal_back_top`` instantiates ``lgm_eq`` and ``lgm_demap`` as they
are connected in ``lgm_top``. ``rst_ni`` is low in the first cycle only, and
``soft_reset_i`` is free in every cycle.

===================== ==========================================================================
Interface             Stand-in
===================== ==========================================================================
Sequencer             A free tone job in any cycle in which a credit is left. The harness
                      counts 64 credits, takes one per tone and gets one back for every beat
                      that leaves the LLR FIFO, as ``lgm_seq`` does.
Weight store          A free weight word and a free invalid flag in every cycle, and free bank
                      tags.
Registers             Free context configuration in every cycle.
LLR and SINR sinks    Free TREADY in every cycle.
===================== ==========================================================================

The proof script cuts the equalized symbols (``x_hat_q19``), the clip
flags of the equalizer and the LLRs of the demapper streams
(``stream_beat_llr_i_q9``, ``stream_beat_llr_q_q9``), so no multiplier,
adder tree or LLR evaluation is left in the model. The zeroing of erased
lanes and the reason path are kept. The register-file macros of the LLR
FIFO are black boxes.

Ingest
~~~~~~

``lgm_formal_ingest_top`` instantiates ``lgm_ingest`` alone at the small
size, with ``WRITE_LATENCY`` of 6 as in its unit testbench. ``rst_ni`` is
low in the first cycle only, and every other input is free in every cycle.
A presented estimate beat (tone, tag and TLAST), estimate job and build job
is held until it is taken, and the estimate samples are free. The task
keeps only the logic that decides TREADY, because every datapath output is
left open and removed before the proof.

Tracked words
~~~~~~~~~~~~~

The order and back-end proofs follow chosen tones rather than every tone.
A free input picks one beat when it is taken (or one tone when it enters
``lgm_eq``), and the order proof also follows the beat taken right after
it. The checker counts the tones that are inside and the tones ahead of
the chosen one, and checks the chosen tone when it is the next to leave.
Because the pick is free, the result holds for every tone.

The RAM of a FIFO (``lgm_fifo`` with its RAM wrapper) is cut, and the
checker stands in for its contents (``dv/formal/lgm_formal_fifo_track.sv``
for the LLR FIFO, the same logic inside the order checker for the data
FIFO). It remembers the row into which the chosen word was written and returns that
word from a read of that row until the row is written again. Every other
read returns any value. This is a sound abstraction of the memory, so a
property proved with it holds for the real RAM. It also keeps the state
small enough for induction.

Running
-------

Run the commands from the repository root. SymbiYosys, Yosys with
``read_slang``, Bitwuzla and ABC must be on the path, and Verilator
for the simulation run.

================================================ =====================================================
Command                                          Purpose
================================================ =====================================================
``make formal``                                  Run every proof and cover task into
                                                 ``build/formal``, one task per two cores and at
                                                 least two at a time, then the concurrent
                                                 versions of the properties in simulation
``python3 dv/formal/run_formal.py order erase``  Run the named tasks only
``python3 dv/formal/run_props_sim.py``           Run the sequencer and back-end unit tests with the
                                                 concurrent versions of the properties and covers
                                                 bound in
================================================ =====================================================

The runner prints one line per property with PASS or FAIL and the depth
reached, or ``proved``, and one line per cover with the cycle in which it
was reached. It then prints the run time of every task and ends with
``N passed, N failed in T s``. It exits nonzero when any property or
cover fails. A task that times out, ends undecided (an induction step
that fails is undecided) or stops on a tool error counts as a failure for
each of its properties. A property that shares a task with a failing one
is reported as undecided and also counts as a failure. A cover that is
not reached, or reached only after the depth of its bounded task, fails.
A failure listed in ``dv/known_issues.txt`` (as
``formal/<task>/<label>``) is reported as KNOWN, counted apart and does
not make the exit status nonzero. The counterexample of a failing task
and the trace of a reached cover are in ``build/formal/<task>/engine_0/``.
Every task takes ``--timeout`` seconds at most (900 by default).

Properties
----------

==================== ============================================================================
Property             Statement
==================== ============================================================================
order_no_extra       No tone leaves the sequencer that was not taken as a data beat.
order_conserve       The beats taken and not yet left equal the beats held in the hold
                     register, the data FIFO and the issue pipeline.
order_tag            The k-th taken data beat leaves as the k-th tone with the same tag.
order_index          It also keeps its tone and symbol index, or it leaves with an erasure of
                     at least the priority of ``ReasonDataIndex``.
order_last           A beat taken with TLAST leaves with ``last``.
order_packet         A tone without ``last`` is followed only by a tone of the same packet.
bank_write_state     A bank RAM is written only while the bank is WRITING.
bank_read_state      An equalizer read of a bank that is neither READY nor LIVE returns
                     ``wbuf_eq_rd_invalid_o`` high and an all-zero word three cycles later.
bank_read_write      An equalizer read is never served from a bank in a cycle in which that
                     bank is written or read back, and a build read-back never meets an H write.
bank_one_access      At most one of the weight write, the H write, the equalizer read and the
                     build read-back reaches a bank in a cycle.
bank_build_alone     No compute job sends tones while a background build runs.
bank_ru_fresh        No packet is bound to a bank built under an RU table that was written
                     before the bind.
erase_desc_error     Every tone of a packet with a malformed descriptor leaves with
                     ``ReasonDescError``, or ``ReasonFlush`` when the packet was flushed.
erase_flush          Every tone admitted after a flush request, of a packet that was open at
                     the request or was accepted during the flush, leaves with ``ReasonFlush``.
erase_reason         Every tone that enters ``lgm_eq`` leaves ``lgm_demap`` with the lowest
                     erasure code of its job reason and its weight word's reason (estimate
                     missing for an invalid read or a word without ``valid``), or code 1 when
                     only the ill-conditioned mark applies.
erase_zero           A tone that leaves with an erasure code has all-zero LLRs. This covers
                     channel changed (8) and inversion invalid (9), which reach the back end
                     from the detector verdict and the weight word.
back_order           The k-th tone into ``lgm_eq`` is the k-th beat out of ``lgm_demap``, with
                     its tone, symbol, tag and last. The closing beat after a soft reset is not
                     a tone. The proof follows the tone through every equalizer and demapper
                     stage, which move one stage per cycle and never stall, and counts the
                     tones ahead of it from the LLR FIFO on.
back_no_extra        No LLR beat other than a closing beat leaves without a tone inside.
back_no_drop         The LLR FIFO is never full when a tone arrives.
back_conserve        The tones that passed the last demapper stage and have not left equal the
                     tones in the LLR FIFO and the output register.
recover_bound        The job of the packet after a malformed one is taken, or the packet is
                     closed without a job, within 64 cycles.
latency_credit       With the demapper returning every credit 6 cycles after its tone, the
                     sequencer never runs out of credits.
latency_admit        A data tone at the head of the FIFO whose bank is bound and READY or
                     LIVE is admitted within 16 cycles.
latency_issue        An admitted tone reaches ``seq_eq_valid_o`` exactly 4 cycles later.
latency_tone         It arrives with the tone index and tag it had at the head of the FIFO.
progress_gap         While taken data beats are inside the sequencer, a tone leaves it at least
                     once in every 28 cycles, through trips in short- and long-delay windows
                     and the hand-over to the bank built for the next long-delay window.
                     Because the tones leave in order, the k-th beat inside leaves within
                     28 k cycles.
drop_data            A data beat whose tag matches no accepted packet is taken within 4 cycles,
                     unless a descriptor with the same tag is presented on ``s_axis_desc`` or
                     was accepted in the last 3 cycles, a flush is requested or under way, or
                     a soft reset is active.
drop_chest           Under the same conditions, an estimate beat whose tag is neither that of
                     the estimate job presented to or held by ingest nor one of
                     ``seq_ingest_later_tags_o`` sees ``seq_ingest_desc_pending_o`` low within
                     4 cycles, so ingest drops it.
drop_ingest          An estimate beat whose tag is neither that of the job presented to or held
                     by ``lgm_ingest`` nor one of its later tags, presented while
                     ``seq_ingest_desc_pending_i`` and the flush are low and no soft reset is
                     active, is taken within 4 cycles.
==================== ============================================================================

The induction proofs need helper assertions (lemmas) that state where the
tracked tones are and how the counts relate. They are proved together
with the properties and carry the prefixes ``order_track_``,
``order_pair_``, ``order_fifo_``, ``back_track_``, ``back_stage_`` and
``fifo_``, besides ``order_hold_slot``, ``back_credit`` and
``back_fifo_count``. The ``erase_ctx_`` lemmas of ``erase_error`` keep the
context slots in a ring from the head with at most one descriptor under
validation, and tie each flagged slot to a valid context whose snapshot
is marked malformed. ``latency_count`` of ``latency_step`` states that
the credits left and the tones admitted and not yet returned by the
demapper stand-in add up to 64. The lemmas follow the implementation
(hold register, FIFO head registers, RAM rows, issue, equalizer and
demapper stages), so they have no simulation counterpart. ``back_credit`` states that the credits
left, the LLR FIFO and the tones in the equalizer and demapper stages add
up to 64. It counts the tones of the first s stages in a register that
moves with the tones, so that every lemma relates two neighbouring stages
only, which keeps the induction step small.

The bank ownership lemmas of ``bank_system`` carry the prefixes
``bank_link_``, ``bank_bind_``, ``bank_ctx_``, ``bank_ring_``,
``bank_win_``, ``bank_bg_``, ``bank_orphan_`` and ``bank_pipe_``, besides
``bank_job_state``, and have no simulation counterpart either. They tie
the ingest and build stand-ins to the binder in ``lgm_seq_bind`` and its bank control in ``lgm_seq_bank`` (a job or build held by a stand-in is the one
the binder has in flight, with the same role and bank). They keep the
context slots in a ring from the head, with the slots taken for estimates
ahead of those still waiting, and the slot of the current job valid and
bound. They describe the reuse window: a bank of the next window exists
exactly when its stage is not empty and only inside an open window, a held
or building bank belongs to a long-delay window and to the background
build job, and the window position never passes the window length. A
compute job that opens a window runs only while no window is open and no
build is under way, and the compute job of the next short-delay window
runs only while no build is under way. Every bank that a job, a build or a
slot of the write pipeline uses is WRITING, with the build flag of the
weight store set for a build only, and an end of job in the pipeline has
no later slot of the same bank behind it. A bank taken from a withdrawn
job stays WRITING and idle until it is released. It is never discarded,
and as the next bank of a window it stays in the writing stage.

The lemmas ``bank_writer``, ``bank_discard_``, ``bank_drain_eoj``,
``bank_drop_state``, ``bank_orphan_`` and the owner lemmas (``bank_job_owner``,
``bank_bind_owner``, ``bank_bg_owner``, ``bank_pipe_owner`` with
``bank_claim_tag``, ``bank_bg_arm_tag``, ``bank_bg_tag`` and ``bank_link_tag``)
follow a build that is discarded and a bank that a compute-now packet takes
over before that build's last writes arrive. A slot of the discarded build
up to its end of job is marked as drained, because the weight store drops
it. Every other slot, job and build of a WRITING bank carries the packet tag
that the bank was claimed with, which is the tag the weight store checks on
every write. Every WRITING bank has a writer that will end it (an end of job
in the pipeline that is not drained, a build, a job or a bound job on that
bank, a taken-back job or a release command), a discarded bank has a build
or an end of job in the pipeline, and while a bank drains, the end of job
of the discarded build is in the pipeline ahead of the new owner's slots.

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
tone. A job that ends within 8 cycles writes at most 8 estimate slots.

The progress task bounds them more tightly, so that a wait of the
sequencer itself fits the depth: ingest takes every job and build at once
and ends each job within 4 cycles, the detector answers within 4 cycles of
the end of the job, a build ends within 4 cycles and every credit returns
6 cycles after its tone. The inputs are presented: while the hold
register of ``lgm_seq_data`` keeps a beat that is not the packet's last,
a beat of that packet or of a later one is presented. Soft resets,
flushes, RU table writes and the configuration stay free.

The drop tasks (``drop_data`` and ``drop_chest``) check the hold rule of
the interface specification (Packets, tags and order) against the limit of
four packets in flight. A beat of an unknown tag may wait only for the
descriptor that carries its tag, so a descriptor that cannot be accepted
never stops the beat, and the beat never stops the packets in flight. The
checker keeps the tags of the descriptors accepted in the last three
cycles, because a beat of such a tag waits in the cycles H to H + 3. A data beat is unknown when
``lgm_seq_data`` finds its tag neither open nor later (``beat_unknown``, as
in the progress task). An estimate beat is unknown when its tag is not that
of the job presented to ingest or held by the ingest stand-in and is not
set in ``seq_ingest_later_tags_o``. Because the estimate stream of the
harness is free in every cycle, the count of an estimate beat restarts when
the presented tag changes. The stand-ins stay free in both tasks, so the
properties hold however late ingest, the detector, the build and the
demapper answer, also while four packets stay in flight and a descriptor
waits for good. Each property runs in its own task, with the other removed,
so that a counterexample to one leaves the other decided. ``drop_ingest``
states the other half of the estimate rule on the ingest harness, with the
same bound and the same notion of an unknown tag.

Tone count of the bounded tasks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bounded erasure task (``erase``) and its cover run the control-plane
harness with ``MAX_TONES=4`` and ``WBUF_TONES=4``. The latency task and
its cover run it with ``MAX_TONES=8`` and ``WBUF_TONES=8``. The other parameters are
those of the other tasks. The tone count changes no rule of the sequencer
or of the weight store. It only sets the largest tone count that
``lgm_seq_desc`` accepts and the depth of each bank, so a packet that
fills a bank is framed, bound, admitted, erased and freed in the same way
as at 16 tones. Note that a descriptor with more tones is still accepted
as input and marked malformed.

The bounded erasure task runs at 4 tones because a bounded proof must hold
a whole packet. At 16 tones a whole clean packet with all its estimates first
leaves the sequencer in cycle 48, and a malformed packet behind it needs
more cycles still, far beyond what ``abc bmc3`` reaches on this harness.
At 4 tones a whole clean packet leaves in cycle 24 and a whole malformed
packet behind it in cycle 28, so both lie inside the 28 cycles of the
proof. The latency task runs at 8 tones because its ingest stand-in fills
at most 8 estimate slots per job. At 16 tones no packet longer than 8
tones could have all its estimates, whereas at 8 tones every packet that
the build accepts can be whole.

``erase_desc_error`` is also proved at 16 tones by k-induction
(``erase_error``), which needs no whole packet. Its checker takes the
flag of a tone's packet when the tone is admitted and checks the reason
4 cycles later at ``seq_eq_valid_o``. It clears the flag of a slot when
the slot is freed, so the ``erase_ctx_`` lemmas can tie every flag to a
live context. The whole data FIFO is cut in this task, so the property
holds for whatever slot and reason the FIFO delivers with a tone.

``latency_credit``, ``latency_issue`` and ``latency_tone`` are proved at
16 tones by k-induction as well (``latency_step``), because they depend
only on the fixed credit return and on the issue pipeline.
``latency_admit`` stays bounded at 8 tones. At 16 tones a job that fills
its bank takes up to 16 cycles, so the admission bound grows to 24 cycles,
and a whole 16-tone packet first leaves in cycle 48, which the latency
cover reached at 16 tones in 324 s. An ``abc bmc3`` run of the latency
task at 16 tones, with jobs of up to 16 cycles and an admission bound of
24, found no counterexample in cycles 1 to 49 in 421 s, and cycle 50 had
not finished two minutes later, when the run was stopped. These two runs
are not part of ``make formal``.

The progress task runs at 16 tones.

Covers
------

A bounded proof says nothing about a situation that needs more cycles than
its depth. Each bounded task therefore has a cover task, which runs the
same harness with the same stand-in bounds and cuts and must reach the
whole situation that the properties are about. The covers are immediate
``cover`` statements in ``lgm_formal_cover.sv`` (erasure and latency),
``lgm_formal_recover_cover.sv`` (recovery) and
``lgm_formal_progress_cover.sv`` (progress). The runner passes a cover
only if it is reached within the depth of the bounded task it stands for.

============== ========================= ====================================================
Task           Cover                     Situation reached
============== ========================= ====================================================
erase_cover    ``cover_packet``          The first packet after reset is a clean 4-tone
                                         packet. Its compute job writes all 4 estimate
                                         slots and its end of job into the weight store, all
                                         4 data beats are taken up to TLAST, and all 4 tones
                                         leave the sequencer without an erasure.
erase_cover    ``cover_malformed``       The first packet is malformed. Its drop job is taken
                                         and done, all 4 data beats are taken, and all 4
                                         tones leave with ``ReasonDescError``.
erase_cover    ``cover_malformed_next``  The first packet is whole and clean as in
                                         ``cover_packet``, and the second packet is
                                         malformed and whole as in ``cover_malformed``.
erase_cover    ``cover_flush_close``     A flush closes a taken estimate job, a tone leaves
                                         with ``ReasonFlush``, and the flush completes.
recover_cover  ``cover_recover_weights`` The compute job of the packet after a malformed one
                                         is taken and writes an estimate slot and its end of
                                         job into its bank.
recover_cover  ``cover_recover_tone``    After that, the first tone of that packet leaves
                                         without an erasure.
latency_cover  ``cover_packet``          As in the erasure task, for a packet of 8 tones,
                                         the most that the build accepts.
progress_cover ``cover_short_trip``      A tone of a short-delay reuse packet whose verdict
                                         tripped leaves with ``ReasonChanChanged``.
progress_cover ``cover_short_rebind``    A packet that builds the next short-delay bank
                                         trips, is moved onto that bank and its tone leaves
                                         without an erasure.
progress_cover ``cover_long_trip``       A tone of a long-delay reuse packet whose verdict
                                         tripped leaves with ``ReasonChanChanged``.
progress_cover ``cover_long_handover``   The background build of the next long-delay bank
                                         ends, the first packet of the next window takes a
                                         detect job on that bank, and its tone leaves without
                                         an erasure.
============== ========================= ====================================================

In every cover the last tone leaves with ``last`` after as many tones as
data beats were taken. The latency task cuts the whole data FIFO, so its
cover counts the tones that leave with the packet's slot, whichever beats
they were taken from. The progress covers assume no soft reset, flush or
RU table write, no malformed descriptor and no framing error in the
status of an estimate job. This only narrows the search, because such a
run is also a run of the proof harness.

Results
-------

The table gives the result of the last run of ``make formal``. A bounded
result holds for every input sequence of the stated number of cycles from
reset. A k-induction result holds for every reachable state. The base
case checks the first k cycles, and the step shows that k cycles in which
every assertion holds are always followed by one more. ``erase_flush``
runs the erasure harness with ``erase_desc_error`` removed, because PDR
proves the flush property alone in seconds but leaves the two together
undecided.

================ ======================================= =============== ========== ======== ======
Task             Properties                              Engine          Depth      Result   Time
================ ======================================= =============== ========== ======== ======
order            order_* (all six)                       smtbmc Bitwuzla k = 3      proved   31 s
erase_back       erase_reason, erase_zero, back_order,   smtbmc Bitwuzla k = 3      proved   17 s
                 back_no_extra, back_conserve
back_credit      back_no_drop                            smtbmc Bitwuzla k = 2      proved   8 s
bank_wbuf        bank_write_state, bank_read_state,      abc pdr         unbounded  proved   10 s
                 bank_read_write
bank_system      bank_one_access, bank_build_alone,      smtbmc Bitwuzla k = 4      proved   34 s
                 bank_read_write
bank_ru          bank_ru_fresh                           smtbmc Bitwuzla k = 4      proved   45 s
erase_flush      erase_flush                             abc pdr         unbounded  proved   42 s
erase_error      erase_desc_error                        smtbmc Bitwuzla k = 5      proved   32 s
latency_step     latency_credit, latency_issue,          smtbmc Bitwuzla k = 5      proved   36 s
                 latency_tone
recover          recover_bound                           abc bmc3        80 cycles  PASS     43 s
erase            erase_desc_error, erase_flush           abc bmc3        28 cycles  PASS     235 s
                 (4 tones)
latency          latency_* (8 tones)                     abc bmc3        40 cycles  PASS     232 s
progress         progress_gap                            abc bmc3        48 cycles  PASS     572 s
drop_data        drop_data                               abc pdr         unbounded  proved   24 s
drop_chest       drop_chest                              abc pdr         unbounded  proved   24 s
drop_ingest      drop_ingest                             abc pdr         unbounded  proved   7 s
================ ======================================= =============== ========== ======== ======

The three drop tasks were run with the hold rule of the interface
specification in place. ``drop_ingest`` is also proved with a bound of one cycle,
so ingest drops such a beat in the cycle in which it is presented, and a
bounded run with its take negated reached a foreign beat taken while a job
is open in cycle 4.

The covers ran with ``smtbmc`` and Bitwuzla, each to the depth of its
bounded task. A cover task stops once every cover in it is reached.

============== ========================= ============ ======== ============ ======
Task           Cover                     Reached in   Depth    Result       Time
============== ========================= ============ ======== ============ ======
erase_cover    ``cover_packet``          cycle 24     28       PASS         292 s
erase_cover    ``cover_malformed``       cycle 16     28       PASS
erase_cover    ``cover_malformed_next``  cycle 28     28       PASS
erase_cover    ``cover_flush_close``     cycle 16     28       PASS
recover_cover  ``cover_recover_weights`` cycle 19     80       PASS         137 s
recover_cover  ``cover_recover_tone``    cycle 23     80       PASS
latency_cover  ``cover_packet``          cycle 32     40       PASS         173 s
progress_cover ``cover_short_trip``      cycle 18     48       PASS         561 s
progress_cover ``cover_short_rebind``    cycle 26     48       PASS
progress_cover ``cover_long_trip``       cycle 18     48       PASS
progress_cover ``cover_long_handover``   cycle 34     48       PASS
============== ========================= ============ ======== ============ ======

The whole run of ``make formal`` in the CI run given in the README ended
with ``46 passed, 0 failed in 606 s``, with the longest tasks started
first. ``progress`` and ``progress_cover`` are the longest (413 s and
408 s), because they run to 48 cycles and the hand-over cover needs four
packets.

The order proof needs k = 3. At k = 2 the step fails on a FIFO state that
no run reaches. ``bank_system`` needs k = 4 since the weight store's read
takes three cycles. At k = 3 the step starts from a state in which the
harness holds an unreadable read in flight that the store does not.
The order and back-end induction proofs were checked against vacuity by
bounded runs of the same harness with one assertion replaced by its
negation. The order harness reached, within 10 cycles, a state in which
both tracked beats had left and, within 7 cycles, a read of the tracked
word back from the FIFO RAM. The back-end harness reached, within 32
cycles, an erased tracked tone leaving ``lgm_demap`` and, within 37
cycles, a tracked tone leaving after a pass through the LLR FIFO RAM.
The erasure, recovery and latency tasks were each run once at 16 tones
with the bound tightened or the property inverted, and each then produced
a counterexample within its depth, so the situations they check (a tone
of a malformed packet, a flushed tone, a waiting head tone, a packet
after a malformed one waiting for its job) are reached. At 4 tones
``cover_malformed`` and ``cover_flush_close`` reach a tone of a malformed
packet and a flushed tone. At 8 tones the latency task with an admission
bound of 2 cycles fails ``latency_admit`` in cycle 16.

``erase_error`` was checked in the same way at 16 tones. With its
assertion negated, a bounded run of the same harness reached a tone of a
malformed packet leaving with ``ReasonDescError`` in cycle 13. The gap
count of ``progress_gap`` runs as intended, because the progress task
fails in cycle 42 with a bound of 24 cycles.

``bank_system`` needs the lemmas listed under `Properties`_, and was
checked against vacuity by a cover run of the same harness. Within 18
cycles it reached an H store of a long-delay window (cycle 17) and a bank
swap, the binder opening the next window on the bank written for it
(cycle 18), both on packets shorter than 16 tones. A background
read-back had not been reached by cycle 18 when the run was stopped.

``bank_wbuf`` runs ``lgm_wbuf`` alone with every input free
(``lgm_formal_wbuf_top``), so its three properties hold for any command
and access sequence. ``bank_system`` checks the bank properties inside
the full harness, where the accesses come from the sequencer and the
stand-ins.

What the proofs leave out
-------------------------

* Depth. ``recover_bound``, ``latency_admit`` and ``progress_gap`` are
  bounded at 80, 40 and 48 cycles after reset, and ``erase_desc_error`` at
  28 cycles in the 4-tone task besides its proof by induction at 16 tones.
  The covers show that these depths hold the first clean tone after a
  malformed packet, a whole 8-tone packet through the latency bound, a
  trip in a short- and in a long-delay window and the hand-over to the
  bank built for the next long-delay window (cycle 34 of 48). A gap that
  starts after cycle 20 is checked only in part. With a bound of 24
  cycles instead of 28 the progress task fails in cycle 42, on a packet
  whose reuse job is taken back after an RU table write and which then
  computes its own weights, so the bound is within 4 cycles of the longest
  wait reached.
  An ``abc pdr`` run of the progress task stopped undecided at a
  15-minute limit in frame 31. A k-induction run at k = 30, with the
  ``bank_system`` lemmas bound in, failed in its step after 4 minutes, and
  its start state was not analysed. ``progress_gap`` is therefore not
  proved for every reachable state.
* Tone count. ``latency_admit`` holds for builds of 8 tones, and the bounded
  ``erase`` task for builds of 4 (see `Tone count of the bounded tasks`_). A
  run at 16 tones outside ``make formal`` found no counterexample to
  ``latency_admit``, with an admission bound of 24 cycles, in cycles 1 to
  49. At 16 tones a whole clean packet with all its estimates needs 48
  cycles. In an ``abc bmc3`` run of the 16-tone bounded erasure task the
  cycles 26, 27 and 28 took about 30, 60 and 80 seconds, and ``smtbmc`` with
  Bitwuzla or Yices and ``btor btormc`` were slower, so 48 cycles are far
  out of reach. At 4 tones the same cycles took about 15, 60 and 180 seconds
  at a load average near 30, so every further cycle would cost several
  minutes. An ``abc pdr`` run of ``erase_desc_error`` alone was stopped
  undecided after 20 minutes, at 16 tones and again at 4 tones (in frame
  18), while ``erase_flush`` alone is proved by PDR in under a minute. An
  ``abc pdr`` run of ``bank_system`` without the lemmas was stopped after 30
  minutes with three of its eight assertions undecided, which is why that
  task uses k-induction with lemmas. An ``abc pdr`` run of the latency task
  was stopped after about 13 minutes with two of four properties undecided.
  The data FIFO (512 entries) never fills within the bounded depths, so
  TREADY backpressure from a full FIFO is left to the unit testbench and to
  the order proof.
* Data. Samples, phases, weights, H words and LLR values are not checked.
  The RU lookup fields of the equalizer job (``ru``, ``nstreams``,
  ``bits_m1``, ``ru_last``) are not checked.
* Descriptor validation. The erasure property of the sequencer takes the
  malformed decision from ``lgm_seq_desc``. Which descriptors are
  malformed is checked by the unit testbench.
* Timing assumptions. ``recover_bound``, ``latency_admit`` and
  ``progress_gap`` hold only under the answer bounds listed above, and
  ``progress_gap`` only while the data input presents the next beat. A
  background build that takes longer, as the real one does at one tone per
  interval, delays the next packet by the remaining build time.
* Other units. The units ingest, gram, inv4, wgen and track appear only as
  stand-ins, and their own protocol duties are assumed, not proved. The
  back-end proof takes the tone job and the weight word as given, so the
  erasure codes set upstream (for example channel changed in ``lgm_seq``
  and inversion invalid in ``lgm_inv4`` and ``lgm_wgen``) are proved to
  reach the output and to zero the LLRs, not to be set in the right cases.
  The estimate hold rule is proved in two halves, ``drop_chest`` on the
  sequencer and ``drop_ingest`` on ``lgm_ingest`` alone, which meet at
  ``seq_ingest_desc_pending_o``. ``drop_ingest`` holds for any pending
  flag, job and later tags, so it also covers sequences that the
  sequencer never sends.
* Held beats. The drop properties leave out a beat whose tag is that of the
  descriptor presented on ``s_axis_desc``, which the rule allows to wait.
  That such a beat does not stop the packets in flight from leaving is not
  proved, because ``progress_gap`` assumes that no beat of an unknown tag
  is presented while the hold register keeps a beat. Which tags are
  unknown is taken from ``lgm_seq_data`` for data beats and from the
  sequencer's job and later tags for estimate beats, not from a model of
  the packets in flight.

Simulation counterparts
-----------------------

``dv/checkers/lgm_formal_props.sv`` and
``dv/checkers/lgm_formal_drop_props.sv`` (bound into ``lgm_seq``),
``dv/checkers/lgm_formal_wbuf_props.sv`` (bound into ``lgm_wbuf``) and
``dv/checkers/lgm_formal_back_props.sv`` (bound into the back-end unit
testbench, next to ``u_eq`` and ``u_demap``) state the same properties as
concurrent SVA. In simulation the order properties follow every tone
through a queue instead of one chosen tone, and the expected reason of a
tone is formed from its job and from the weight word that the equalizer
captures for it. The properties that need bounded stand-ins are stated in
the form that holds for any environment: ``latency_admit`` requires
admission in the same cycle once the head tone's estimates are done, its
verdict is known, its bank is readable and a credit is available, and
``recover_bound`` counts only the cycles in which the packet after a
malformed one could be bound (earlier jobs done, a bank free, no build
running). ``progress_gap`` counts only the cycles in which the sequencer
owes the wait: no job presented and not taken, none in ingest, no verdict
pending, no build under way, no bank WRITING, no context waiting for
credits, a credit left, and a beat presented while the hold register keeps
a beat that is not its packet's last. The drop properties follow the
estimate job in ingest from its handshake to its done, and count no cycle
before ``rst_ready_ni`` rises. ``drop_ingest`` has no counterpart, because
neither unit testbench run here contains ``lgm_ingest``.
``bank_build_alone`` is stated on the binder, because the
testbench has no write pipeline stand-in: no compute job is in flight in
ingest while a background build is in flight. ``latency_credit`` has no counterpart, because the testbench
stalls the demapper on purpose, and neither have the lemmas.

``lgm_formal_props.sv`` carries the nine covers of the sequencer as ``cover
property``, written for any packet length. ``cover_packet`` and
``cover_malformed`` follow one packet at a time from its descriptor to its
last tone. Because the testbench writes no weight slots of its own,
``cover_packet`` takes a done of the compute job whose status has the
packet's tone count as its watermark and no framing error as every
estimate written, and ``cover_recover_weights`` takes the bank's move to
READY as its weights written. ``cover_malformed_next`` has no counterpart,
because in simulation ``cover_packet`` and ``cover_malformed`` already
follow every packet, whatever came before it. The four progress covers
are the same as in the proof.

``run_props_sim.py`` builds the sequencer unit testbench with the first
three checkers and Verilator's ``--coverage-user``, runs all its tests on
seed 1, each in its own folder, and adds up the cover counts from their
``coverage.dat`` files. A cover that no test reaches, or a test that
leaves no counts, is a failure. It then builds the back-end unit
testbench at 8x4 and at 2x2 with the back-end checker and runs its
cases. ``make formal`` runs it after the proofs, so CI runs it too. In the last
run all 41 sequencer tests, the covers and the 15 back-end cases
passed (65 passed, 0 failed), and no property failed. The covers were
reached as follows.

========================= =====
Cover                     Hits
========================= =====
``cover_packet``          33
``cover_malformed``       3
``cover_flush_close``     2
``cover_recover_weights`` 3
``cover_recover_tone``    63
``cover_short_trip``      56
``cover_short_rebind``    32
``cover_long_trip``       56
``cover_long_handover``   256
========================= =====

With ``progress_gap`` bounded at 3 cycles instead of 28, the tests
``rate``, ``long_nw2`` and ``recompute_b2b`` fail, so the count does run in
the tests.
