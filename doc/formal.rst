Formal proofs
=============

Three blocks carry rules that random simulation tends to miss because they are about ordering and
ownership over long runs: the commit gate of qn_upd, the scoreboard with the dispatch point in
qn_cmd, and the read slots of qn_dma_rd. We prove them with SymbiYosys on small configurations. Each
proof is a harness module in dv/formal that drives the block from free inputs, restricts those
inputs to what a legal neighbour can do, keeps a small reference of what the block must do, and
checks the block against it with immediate assertions. The same properties are written as concurrent
assertions in dv/sva/qn_<module>_formal_chk.sv, bound like the other checkers, so a simulation that
compiles them with --assert checks them too.

Running
-------

``make -C dv/formal all BUILD=<dir>`` runs the proof and witness tasks of the three blocks. The two
deep bounded runs of qn_upd (the gate with the full reference, and the witness of a committed step)
take a quarter of an hour or more each and have their own target, ``long``. A task that fails, ends
undecided or runs into its time limit stops make with an error. Yosys needs
``TMPDIR=/tmp`` here because abc hangs with a long temporary path, and the Makefile sets it.

Every proof task is paired with a witness task. The witness asserts the negation of a deep event
(for example a COMMIT that fails its table check and completes) and is expected to fail. If the
environment were so tight that the event could not happen, the witness would pass and make would
stop, so a proof cannot pass only because its assertions are never exercised.

Commit gate (qn_upd)
--------------------

The harness feeds STEP_BEGIN and COMMIT alternately, one at a time, each held until it is taken,
with a random skip bit, tag and table. Faults, pending-flag writes and clears, and screening reports
are random, except between the dispatch of a STEP_BEGIN and its completion, where the barrier
guarantees that nothing else runs. The scratchpad read port grants within two cycles and returns data
exactly four cycles after the grant. The writeback accepts within two cycles and reports each word
written within three, and the record port takes and completes the record within three cycles each.

Three shortcuts keep the state small. qn_fp_add, qn_fp_mul and qn_f32_to_bf16 are replaced by
modules with free outputs (dv/formal/stub), so every FP result the unit can see is possible. A table
has one or two entries at word 0, 7 or 14, and each entry field takes one of four values on either
side of its region limit, with a COUNT of 16, 32, 24, 0 or 16400 and a finite or infinite η. A
gradient word is either all zeros or holds an infinity in lane 0.

The harness keeps its own step state from the ports: whether a step is open, the pending-fault flag,
and whether a fault, a screening report or the pending flag at STEP_BEGIN has marked the step. The
unit registers faults, flag writes and screening reports once before using them, so the reference
uses the same one-cycle delay. The decision point is the unit's own ``decided`` bit, and a fault
counts for the step only while the step is open and undecided.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Gate
     - A word leaves for the writeback only in state PASS_TWO of a COMMIT, after the decision, with
       no step flag set, never in a step marked by the reference and never for a COMMIT with the
       skip bit.
   * - Flags follow the reference
     - Once the reference has marked the open step, the unit has a flag set.
   * - Decision inside COMMIT
     - ``decided`` and ``committing`` are set only while the harness has a COMMIT outstanding, and
       the unit's step state matches the reference.
   * - Pending flag
     - The pending-fault flag equals the reference at every cycle, which covers faults after the
       decision going to the pending flag instead of the step.
   * - Outcome
     - At the completion of COMMIT, H_FLAGS bit 0 equals the unit's flags, and it is set for every
       step the reference marked or that carried the skip bit.
   * - STEP_SKIPPED once
     - STEP_SKIPPED pulses at most once per step and only inside a step, the number of pulses
       always equals ``skip_reported``, and after the decision ``skip_reported`` equals the flags.
       Together with the outcome row this gives exactly one pulse for a skipped step and none for a
       committed one.
   * - Completions
     - Every completion answers the outstanding command with its tag. STEP_BEGIN completes within 8
       cycles of being taken.

Scoreboard ordering (qn_cmd_sb)
-------------------------------

The harness instantiates qn_cmd_sb with qn_cmd_dispatch, because the dispatch decision sits in the
latter. A decoded command is held until taken and is a DMA, array or vector command, a NOP, a
STEP_BEGIN or a COMMIT, with four hulls on word addresses 0 to 3 (hulls 0 and 1 read, 2 and 3
written), an optional static cause, a fetch-error marker and a master-load bit. Stop, flush (only
with stop) and abort are random. The unit queues accept at random. A unit completes only commands it
has accepted, in any order, and two completions never name one command in the same cycle.

The harness numbers commands as they are taken and records every dispatched command with its hulls
until its completion.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Program order
     - A new command is taken only when the candidate retires in the same cycle, and candidates retire
       in the order they were taken, a flushed candidate being skipped.
   * - Hazards
     - No command is dispatched while one of its hulls overlaps a hull of an uncompleted older
       command as RAW, WAR or WAW.
   * - Barriers
     - STEP_BEGIN and COMMIT are dispatched only into an empty scoreboard, and nothing is dispatched
       while a barrier is in flight.
   * - Release exactly once
     - The scoreboard's valid bits equal the harness record at every cycle (set at dispatch, clear
       the cycle after the completion), and a tag is given only when free.

Read slots (qn_dma_rd)
----------------------

The AXI subordinate takes at most one burst per ID, answers it with exactly ARLEN + 1 beats with
RLAST on the last, interleaves IDs freely, holds R stable while RREADY is low and raises ARREADY
within two cycles. Every load is one burst of one to eight beats (LOAD or LOAD_CVT, no 4 KiB edge)
and writes its own eight scratchpad words at tag × 8. Ring fetches of one to eight beats come at
random. The scratchpad write port grants within two cycles. All 32 slots are kept, because the slot
count is a shared constant.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - AR form
     - Every AR is an INCR burst of 32-byte beats, at most eight beats, on ID 0 to 32, inside one
       4 KiB page, and stays unchanged while ARREADY is low.
   * - No AR for a busy ID
     - An AR is never issued on an ID that still has a burst outstanding, and a load AR goes to a slot
       that is marked busy.
   * - Slot life
     - A slot is busy while its burst has beats outstanding and is freed only two cycles after its
       last beat was taken, so it is freed exactly once per burst. An R beat is therefore never taken
       for a slot that is not busy. A watched slot (any of the 32) is never busy without an
       outstanding burst for more than 8 cycles.
   * - Ring fetch
     - Fetch beats come back only for an open fetch, with the last flag on the last requested beat.
   * - Load accounting
     - Each load asks for exactly the beats it needs, completes once and in order with its own tag,
       after all its beats, with the first error response, and writes each of its words exactly once.

Results
-------

Unbounded results come from abc pdr. Bounded results come from abc bmc3 and hold for the stated
number of cycles from reset. The run times are wall-clock times on a shared machine that was heavily
loaded, and the CPU time is given in parentheses. The results are for the RTL of commit 8c82efb.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Engine
     - Depth
     - Result
     - Run time
   * - qn_upd prove
     - Flags follow, decision inside COMMIT, pending flag, STEP_SKIPPED once, outcome equals the
       flags, completions (12 assertions)
     - abc pdr
     - unbounded
     - pass
     - 10 min 30 s (5 min)
   * - qn_upd full (``long``)
     - Gate and the reference outcome of table, gradient and written words
     - abc bmc3
     - 170
     - not finished, no counterexample in the first 71 cycles
     - stopped after 13 min
   * - qn_upd reach_skip
     - Witness: a two-entry COMMIT that fails its table check completes
     - abc bmc3
     - 200
     - reached at cycle 40
     - 11 s
   * - qn_upd reach_write (``long``)
     - Witness: a committed step writes more than two words and completes
     - abc bmc3
     - 200
     - reached at cycle 159
     - 21 min 54 s (14 min 5 s)
   * - qn_cmd_sb prove
     - Program order, hazards, barriers, release exactly once (10 assertions)
     - abc pdr
     - unbounded
     - pass
     - 8 min 15 s (3 min 53 s)
   * - qn_cmd_sb reach
     - Witness: a dispatch with two live entries after a barrier has completed
     - abc bmc3
     - 20
     - reached at cycle 10
     - 18 s
   * - qn_dma_rd prove
     - AR form, no AR for a busy ID, slot life, ring fetch (72 assertions, two per slot)
     - abc pdr
     - unbounded
     - pass
     - 1 min 13 s (33 s)
   * - qn_dma_rd full
     - The above, load accounting and the watched-slot bound
     - abc bmc3
     - 16
     - pass
     - 58 s (30 s)
   * - qn_dma_rd reach
     - Witness: a two-word LOAD_CVT completes after a ring fetch, with another load open
     - abc bmc3
     - 40
     - reached at cycle 13
     - 14 s

Open items
----------

The gate itself (no word to the writeback outside pass 2 of a clean step) is not proved. Neither abc
pdr (ten minutes) nor k-induction with depth 40 (twenty minutes) decided it, and the bounded run
stopped at 71 cycles, before the first master write, which needs about 160 cycles from reset (see
the reach_write witness). Every lemma around the gate is proved unbounded. The gate needs a
strengthening invariant of the pass 2 pipeline of qn_upd_pass (no word in the landing FIFO, the
element pipeline or the output FIFO unless the unit is in PASS_TWO) before pdr can close it.

The bound on the length of a COMMIT is not proved. The shortest committed step already takes about
160 cycles from reset, and two 32-element entries with the environment delays above take longer,
which is out of reach of the bounded engines here. pdr cannot relate a cycle counter to the progress
of the table walker. A bound per unit state (check, pass 1, norm, pass 2, record) is the next step.

The load accounting of qn_dma_rd and the progress bound of a watched slot hold for 16 cycles only,
which covers about two loads. The simulation copy of the load accounting checks only the completion
order, because matching scratchpad words to loads needs the layout of the formal harness.
