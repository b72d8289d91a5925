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

``make -C dv/formal ci BUILD=<dir>`` runs every decided task at once, eight at a time, and gives
each task 360 seconds of wall time. A task that fails, ends undecided or runs out of time fails the
target, and the target prints one line per task and the wall and CPU time of the whole run.
``make -C dv/formal all BUILD=<dir>`` runs the same tasks one after the other without the limit. The
deep bounded runs of qn_upd take a quarter of an hour or more each and have their own target,
``long``. Yosys needs ``TMPDIR=/tmp`` here because abc hangs with a long temporary path, and the
Makefile sets it.

Every proof task is paired with a witness task. The witness asserts the negation of a deep event
(for example a COMMIT that fails its table check and completes) and is expected to fail. If the
environment were so tight that the event could not happen, the witness would pass and make would
stop, so a proof cannot pass only because its assertions are never exercised.

Unbounded results come from abc pdr or from k-induction (smtbmc with yices). A k-induction proof
holds for every reachable state, and it closes because the harness states enough invariants of the
design (the strengthening lemmas below) for the property set to be inductive at the given depth.
Bounded results come from abc bmc3 and hold for the stated number of cycles from reset. The COMMIT
length tasks are the exception. Their runs end one cycle past a deadline that every run must meet,
and some start from a set of states instead of reset, so together they bound every COMMIT (see
COMMIT length).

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

The gate is proved in two parts. The ``gate`` task shows that a word reaches the writeback only in
state PASS_TWO, after the decision, while the unit is committing and no step flag is set. It reads
free scratchpad data instead of the table model, so the result holds for every table and every
gradient. The ``prove`` task shows that a decision with no flag set is one the reference agrees with
(the step was not marked and the COMMIT has no skip bit). Together they give the full gate: a word
leaves for the writeback only in pass 2 of a clean step. The ``gate`` and ``progress`` tasks keep
every environment rule of the other qn_upd tasks and only free the scratchpad data, so every trace
of the qn_upd witnesses is also one of theirs, and their environment is not empty either.

The ``gate`` task closes because the harness also states how the pass 2 pipeline of qn_upd_pass is
tied to the unit state. For example, when the walker is idle the pass 2 element pipeline, the output
FIFO, the output register and the count of words not yet written are all empty, and a word can only
be in them while the walker is busy in pass 2. The landing FIFO is covered by an exact count: the
reserved room equals the word read still waiting for its grant, plus the word reads in the
scratchpad pipeline, plus the words in the FIFO.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - Gate
     - A word leaves for the writeback only in state PASS_TWO, after the decision, while the unit
       is committing and no step flag is set (``gate`` task).
   * - Clean decision
     - A decision with no flag set is taken only in a step the reference has not marked and for a
       COMMIT without the skip bit (``prove`` task).
   * - Unit state lemmas
     - PASS_TWO and NORM are entered only after the decision, ``decided`` implies ``committing``,
       and ``committing`` is set from COMMIT until the record is published.
   * - Walker lemmas
     - The walker is busy only in the unit state of its pass (check, pass 1 or pass 2), its start
       and done pulses meet an idle walker in the right unit state, and it scales only in pass 2.
   * - Pipeline lemmas
     - Nothing is in the pass 2 pipeline, the output FIFO, the output register or the write count
       while the walker is idle or outside pass 2.
   * - Read lemmas
     - At most one table entry read is in flight and only while the walker waits for it, word reads
       are issued only while streaming, the landing FIFO room matches the reads in flight, both
       FIFO counts match their pointers, and no word is pushed into a full landing FIFO or queue.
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

The ``prove`` task carries its own induction lemmas, which tie the command in flight to the unit
state (for example, an outstanding COMMIT has the unit's tag and skip bit, and the unit is past
BEGIN), tie the harness copies of faults and flag writes to the unit's input registers, and keep the
record port in RECORD_WAIT.

COMMIT progress (qn_upd)
------------------------

A COMMIT passes through the unit states COMMIT, CHECK, PASS_ONE, NORM, PASS_TWO (or SKIP and
SCALE_DOWN), RECORD, RECORD_WAIT and PUBLISH. We bound the time in each state separately, because
one bound over the whole COMMIT needs a counter that pdr cannot relate to the walker. The
``progress`` task proves the bounds below by k-induction on the harness of the ``gate`` task, so
they hold for every table and every gradient. It counts the cycles the unit, the walker and the
norm sequence have spent in their current state, and it ties some of these counts to the unit's own
counters (for example, the cycles in COMMIT plus the settle count equal 4).

.. list-table::
   :header-rows: 1

   * - State
     - Bound
     - How
   * - COMMIT
     - exactly 5 cycles
     - proved
   * - SKIP, SCALE_DOWN, SCALE_UP, RECORD, PUBLISH
     - 1 cycle each
     - proved
   * - RECORD_WAIT
     - at most 8 cycles with the record port of the harness
     - proved
   * - CHECK
     - at most 2 + 11 × (entries) cycles
     - derived from the proved walker bounds
   * - NORM
     - at most 164 cycles
     - proved
   * - PASS_ONE and PASS_TWO
     - entry read and scale bounded, streaming not bounded
     - partly proved

The walker bounds are proved per walker state. Reading a table entry takes one cycle to issue and
at most 8 more until the entry is back, using the entry takes one cycle, and in the check pass the
finish step takes one cycle, so each entry costs at most 11 cycles. In pass 2 the scale step runs
for exactly 12 cycles (its counter equals the cycles spent there). The unit is in CHECK, PASS_ONE or
PASS_TWO with an idle walker only in the cycle of the start pulse and the cycle of the done pulse.

The norm sequence of qn_upd_norm stays at most 7 cycles in any of its steps and runs its Newton loop
at most 3 times (NEWTON_STEPS), and it is idle whenever the unit is outside NORM. The longest path
through its state graph has 23 steps. The harness numbers every step by its place on that path (the
Newton steps by their iteration as well) and proves that the unit has been in NORM for at most
1 + 7 × (place − 1) cycles plus the age of the current step. Every step change moves to a higher
place, so this closes by induction and gives the 164 cycles above.

The simulation copy checks the COMMIT, one-cycle, scale and norm step bounds and the rule about
an idle walker in a pass state. The RECORD_WAIT and entry read bounds depend on the port delays of
the harness, which the top-level testbench does not keep (its record goes through AXI with a memory
latency of 200 cycles by default), so they have no simulation copy.

The streaming part of pass 1 and pass 2 (the walker states STREAM, SETTLE and FINISH) is not
bounded by a proof for every table. Their length depends on the number of gradient words, on the
writeback and on the drain of the element pipelines, and a k-induction over a full word needs a
depth we could not afford here. For tables of one or two entries of 16 elements the COMMIT length
proof below bounds them.

COMMIT length (qn_upd)
----------------------

qn_upd_bound_formal.sv measures a whole COMMIT. The harness issues STEP_BEGIN and then one COMMIT,
and counts the cycles from the acceptance of the COMMIT (the first cycle counts as 1) to the cycle
in which the health record request (upd_dma_rec_valid) is raised. The table has one entry of 16
elements (two gradient words, two master words and one copy word), or two such entries with
QN_FORMAL_TWO_ENTRIES. 16 is the smallest COUNT the table check accepts, so no smaller table runs
pass 2. Each entry is either good or breaks its count or its step size, and every gradient word
either holds an infinity or is clean, so the COMMIT can also skip at the table check or after
pass 1. The scratchpad grant, the writeback ready and the written report are each held low for at
most S = 2 consecutive cycles. Faults and screening reports stay quiet, because with them a step
can only take a shorter skip path.

Under these rules the record request comes by the count below, for every COMMIT the harness can
issue and not only for a number of cycles from reset. The harness issues its COMMIT right after
reset and one STEP_BEGIN. A COMMIT later in a run meets other values of the loss scale and the step
count, which the timing does not depend on, but that is not proved.

.. list-table::
   :header-rows: 1

   * - Table
     - Skipped at the table check or after pass 1
     - Committed (pass 2 runs)
   * - one entry
     - 86
     - 330
   * - two entries
     - 141
     - 457

How the proof is split
~~~~~~~~~~~~~~~~~~~~~~

One bounded run from reset to the record request does not finish. abc bmc3 spent 22 minutes at the
PASS_TWO deadline of a one-entry table (cycle 351) without an answer. Started in pass 2 with two
entries, it was still at the deadline after 10 minutes. Asserting the pass 2 start state in the
run from reset to the end of NORM cost the two-entry task 5 to 7 minutes of CPU instead of about one. We
therefore cut the COMMIT at three points where the unit is quiet, the first cycle of NORM, the first
cycle of PASS_TWO and the first cycle in which the walker reads the second entry of pass 2, and
prove each part on its own:

1. From the acceptance to NORM. Tasks ``one`` and ``two`` run from reset and assert a deadline for
   every unit state up to the end of NORM, as before. Tasks ``enter_one`` and ``enter_two`` run
   from reset to one cycle past the pass 1 deadline and assert that the first cycle of NORM is the
   one with the norm start pulse and that the unit is then in the cut state ``norm_ready``.
2. Through NORM (``norm_one``, ``norm_two``). Starting in ``norm_ready``, the cut state holds as
   long as the unit stays in NORM, and the unit leaves NORM into PASS_TWO with the pass 2 start
   pulse and in the cut state ``pass_two_ready``. This part is proved by k-induction at depth 2,
   so it needs no deadline. The NORM deadline comes from part 1.
3. A one-entry pass 2, from its first cycle to the record request (``pass_two_one``).
4. A two-entry pass 2, first up to the cycle in which the walker starts to read the second entry
   (``pass_two_first``), which also asserts that the unit is then in the cut state
   ``entry_ready``, and from there to the record request (``pass_two_last``).

In every cut state the walker has no read outstanding, the landing FIFO, the pass 2 element
pipeline, the output queue and its register are empty, every word sent to the writeback has been
reported written, no start or done pulse of another pass is pending, and the table is the one the
COMMIT checked. At the first two cuts the walker is idle, and at the third it is about to read
entry 1 in pass 2 mode. In NORM the decision has been taken with no flag set, and the norm sequence
is idle whenever its done pulse or the start pulse is high. At the pass 2 cuts the norm sequence is
idle. The two FIFOs must also have equal read and write pointers. Our first run left them out, and
an empty landing FIFO with a stray read pointer handed out stale words, so pass 2 paired the wrong
words and hung.

Parts 2 to 4 apply no reset. Every register starts free and the harness assumes only the cut state
in the first cycle, so they start from every state that the part before can hand over. Each pass 2
task runs one cycle past its deadline, so a pass proves the deadline from every such start. Parts 1
and 4 see every COMMIT that reaches their cut, because the deadline before the cut is asserted and
the run reaches one cycle past it. The COMMIT is taken in cycle 8 after reset, so count k falls in
cycle 8 + k, and the tasks assert that cycle as well.

The counts of the parts add up as follows. The first cycle of PASS_TWO comes by count 247 (302 with
two entries). Counting that cycle as 1, a one-entry pass 2 leaves PASS_TWO by 81 and raises the
record request by 84, so the request comes by 247 + 84 − 1 = 330. With two entries the walker
starts the second entry by 74, that is by count 302 + 73 = 375, and counting that cycle as 1 the
unit leaves PASS_TWO by 80 and raises the request by 83, so by 375 + 83 − 1 = 457.

.. list-table::
   :header-rows: 1

   * - State
     - Cycles in the state
     - Last count in the state, one entry (two)
   * - COMMIT
     - 5
     - 5
   * - CHECK
     - 2 + 11 × entries
     - 18 (29)
   * - PASS_ONE
     - 20 + 44 × entries
     - 82 (137)
   * - SKIP, SCALE_DOWN, RECORD
     - 1 each
     - record request by 86 (141)
   * - NORM
     - 164
     - 246 (301)
   * - PASS_TWO
     - 81 for one entry, 74 + 80 − 1 = 153 for two
     - 327 (454)
   * - SCALE_UP, RECORD
     - 1 each
     - record request by 330 (457)

COMMIT, CHECK and NORM use the bounds of the progress task, and the pass 1 figure is our estimate,
which tasks ``one`` and ``two`` check. The pass 2 figures are exact. With one cycle less abc bmc3
finds a run that misses each of them (80, 73 and 79 cycles fail at frames 80, 73 and 79). The
witness task ``pass_two_short`` keeps the first of these runs in CI and must fail. ``reach`` shows
that a COMMIT from reset gets into pass 2, so parts 1 and 2 meet their cuts, and ``norm_reach``
shows that a unit started in ``norm_ready`` gets into pass 2 (at frame 14), so the assumption of
part 2 leaves runs to check.

The harness assumes the NORM bound instead of proving it again. The progress task proves it by
induction for every state of the unit. Without the assumption abc bmc3 did not get past the NORM
deadline in the 3 minutes we gave it, because it has to redo the 23 norm steps for every cycle in
which NORM can start. Every other deadline is asserted. Flags cannot be set in this harness, so NORM
is always followed by pass 2 here. We checked that the deadlines of part 1 can fail. With a pass 1
budget of 20 + 20 × entries cycles, abc bmc3 found a counterexample at cycle 67 in 7 seconds of CPU.

.. list-table::
   :header-rows: 1

   * - Task
     - Part
     - Table
     - Depth
     - Target
   * - ``one``
     - deadlines from the acceptance to the end of NORM
     - one entry
     - 256
     - ``ci``
   * - ``two``
     - deadlines from the acceptance to the end of NORM
     - two entries
     - 311
     - ``ci``
   * - ``reach``
     - witness that pass 2 starts (expected to fail)
     - one entry
     - 256
     - ``ci``
   * - ``enter_one``
     - NORM entered in ``norm_ready``
     - one entry
     - 92
     - ``ci``
   * - ``enter_two``
     - NORM entered in ``norm_ready``
     - two entries
     - 147
     - ``ci``
   * - ``norm_one``
     - ``norm_ready`` kept in NORM, PASS_TWO entered in ``pass_two_ready``
     - one entry
     - k-induction, 2
     - ``ci``
   * - ``norm_two``
     - as ``norm_one``
     - two entries
     - k-induction, 2
     - ``ci``
   * - ``norm_reach``
     - witness that PASS_TWO follows ``norm_ready`` (expected to fail)
     - one entry
     - 40
     - ``ci``
   * - ``pass_two_one``
     - PASS_TWO by 81, record request by 84
     - one entry
     - 85
     - ``ci``
   * - ``pass_two_first``
     - second entry started by 74 and quiet
     - two entries
     - 75
     - ``ci``
   * - ``pass_two_last``
     - PASS_TWO by 80, record request by 83
     - two entries
     - 84
     - ``ci``
   * - ``pass_two_short``
     - witness, ``pass_two_one`` with 80 (expected to fail)
     - one entry
     - 85
     - ``ci``
   * - ``full``
     - whole COMMIT in one run, record request by 330
     - one entry
     - 340
     - ``long``, not decided

The simulation copy is dv/sva/qn_upd_commit_chk.sv, bound into qn_upd in every top-level test. Its
check a_commit_proved is the proved property. It arms for a COMMIT taken with no skip bit and no
flag set whose table has one or two entries, and it disarms if an entry of the check pass does not
hold 16 elements, if a fault, a pending-flag write or clear or a screening report arrives, or if a
port is held off for more than two cycles in a row. While armed, the record request must come by
count 330 (one entry) or 457 (two entries).

The top bounds none of the port stalls, so every COMMIT is also checked against a budget
(a_commit_bound). The budget is 512 cycles, 256 per table entry and 48 per gradient word, summed
over the entries as the check pass reads them. The COMMIT tests at N = 4 take about 150 cycles, 70
per entry and 17 per gradient word (for example 3,552 cycles for the 192 words of step_fc and 35,101
cycles for the 2,048 words of corner_reset_commit), so the budget leaves at least a factor of two.
For the tables of the proof it comes to 864 and 1,216 cycles, above the proved bounds. Building the
testbench with ``EXTRA_VFLAGS=+define+QN_COMMIT_CHK_TIGHT=200`` replaces the budget by a flat 200
cycles, and corner_commit_table then fails at the first COMMIT that runs longer.
``+define+QN_COMMIT_CHK_PROVED_TIGHT=<n>`` does the same for the proved bound. With 100 cycles,
corner_commit_table, corner_loss_scale_limits and review_stale_nan_gradient fail at N = 4 with a
COMMIT of 101 cycles, so these tests arm the check, while corner_nan_last_lane, checker_sanity and
step_fc pass because none of their COMMITs is armed and longer than 100 cycles. With the proved
bounds, ``make -C dv/tb tests`` passed 68 of 68 at N = 4 and 68 of 68 at N = 16.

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
random, and the fetching level is a free input. The scratchpad write port grants within two
cycles. All 32 slots are kept, because the slot count is a shared constant.

An AXI read returns exactly once in the following sense, and all of it is proved unbounded. An
AR is issued only on an ID without a burst outstanding, and a load AR names a busy slot. Every
accepted R beat of a load ID belongs to a burst that is outstanding (the subordinate never answers
an ID it has not been asked on), and a slot stays busy as long as its burst is outstanding, so every
beat lands on the busy slot its ID names and no other. A slot is freed only two cycles after the
last beat of its burst (so never twice per burst), and the ``release`` task shows it is freed two
cycles after that beat in every case (so never missed). Before its AR is accepted a busy slot always
has the AR waiting in the AR register or the skid register, which the subordinate must take within
two cycles. The per-load accounting (every beat counted against its load and every word written
exactly once) is bounded at 16 cycles, which covers about two loads.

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
       last beat was taken, so it is freed at most once per burst. An R beat is therefore never taken
       for a slot that is not busy.
   * - Slot release
     - A watched slot (any of the 32) that is busy without a burst outstanding has its AR waiting in
       the AR register or the skid register, or had its last beat taken in the cycle before. It is
       free two cycles after its last beat, so it is freed at least once per burst.
   * - Watched-slot bound
     - A watched slot is never busy without an outstanding burst for more than 8 cycles.
   * - Ring fetch
     - Fetch beats come back only for an open fetch whose AR went out, with the last flag on the
       last requested beat. A fetch AR goes up only for an open fetch, once, and only if fetching was
       on in the cycle before. A withdrawn fetch never had its AR up.
   * - Ring read busy
     - dma_regs_fetch_busy is set exactly from the first cycle of a fetch's ARVALID through the
       cycle in which its last beat is handed to qn_cmd, so never for a withdrawn fetch
       (a_fetch_busy_open).
   * - Load accounting
     - Each load asks for exactly the beats it needs, completes once and in order with its own tag,
       after all its beats, with the first error response, and writes each of its words exactly once.

Results
-------

The results are for the RTL of this release. The times come from one run of
``make formal JOBS=2`` (two tasks at a time) on the shared machine at a load average of 21 to 25 on
8 cores, so every task ran at a fraction of a core. We give the wall time and, in parentheses, the
CPU time that GNU time recorded for the task. The run took 1,062 s of wall time and 617 s of CPU.
19 of the 22 tasks passed, and three reached the 360-second limit, as described below the table.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Engine
     - Depth
     - Result
     - Run time
   * - qn_upd gate
     - Gate with its unit state, walker, pipeline and read lemmas (26 assertions), free scratchpad
       data
     - k-induction
     - unbounded
     - pass
     - 11 s (4 s)
   * - qn_upd prove
     - Clean decision, flags follow, decision inside COMMIT, pending flag, STEP_SKIPPED once,
       outcome, completions and their induction lemmas (37 assertions)
     - k-induction
     - unbounded
     - pass
     - 11 s (4 s)
   * - qn_upd progress
     - Gate lemmas and the bounds of the fixed COMMIT steps, the walker entry steps, the norm
       steps and the whole norm sequence (48 assertions)
     - k-induction
     - unbounded
     - pass
     - 14 s (5 s)
   * - qn_upd reach_skip
     - Witness: a two-entry COMMIT that fails its table check completes
     - abc bmc3
     - 200
     - reached
     - 24 s (7 s)
   * - qn_upd_bound one
     - COMMIT deadlines up to the end of NORM, one entry
     - abc bmc3
     - 256
     - pass
     - 57 s (19 s)
   * - qn_upd_bound two
     - COMMIT deadlines up to the end of NORM, two entries
     - abc bmc3
     - 311
     - pass
     - 1 min 59 s (35 s)
   * - qn_upd_bound reach
     - Witness: pass 2 of a COMMIT starts
     - abc bmc3
     - 256
     - reached at frame 97
     - 53 s (16 s)
   * - qn_upd_bound enter_one
     - NORM entered in the cut state, one entry
     - abc bmc3
     - 92
     - pass
     - 1 min 15 s (23 s)
   * - qn_upd_bound enter_two
     - NORM entered in the cut state, two entries
     - abc bmc3
     - 147
     - limit reached at frame 141, see below
     - 6 min (2 min 20 s)
   * - qn_upd_bound norm_one
     - Cut state kept through NORM, PASS_TWO entered in its cut state, one entry
     - k-induction
     - unbounded (depth 2)
     - pass
     - 10 s (4 s)
   * - qn_upd_bound norm_two
     - The same, two entries
     - k-induction
     - unbounded (depth 2)
     - pass
     - 9 s (3 s)
   * - qn_upd_bound norm_reach
     - Witness: pass 2 follows the NORM cut state
     - abc bmc3
     - 40
     - reached at frame 14
     - 13 s (5 s)
   * - qn_upd_bound pass_two_one
     - PASS_TWO left by 81 and record request by 84, one entry
     - abc bmc3
     - 85
     - pass
     - 1 min 30 s (35 s)
   * - qn_upd_bound pass_two_first
     - Second entry started by 74 in its cut state
     - abc bmc3
     - 75
     - pass
     - 3 min 5 s (1 min 19 s)
   * - qn_upd_bound pass_two_last
     - PASS_TWO left by 80 and record request by 83 from the second entry
     - abc bmc3
     - 84
     - pass
     - 1 min 32 s (33 s)
   * - qn_upd_bound pass_two_short
     - Witness: pass_two_one with 80 cycles
     - abc bmc3
     - 85
     - reached at frame 80
     - 1 min 9 s (25 s)
   * - qn_upd_bound full (``long``)
     - Record request by count 330 in one run, one entry
     - abc bmc3
     - 340
     - not run on this RTL, earlier (345 cycles) stopped undecided at cycle 351
     - 22 min 30 s (22 min 21 s) earlier
   * - qn_upd full (``long``)
     - Reference outcome of table, gradient and written words, and a COMMIT bound of 400 cycles
     - abc bmc3
     - 170
     - stopped at frame 115 without a counterexample
     - not recorded
   * - qn_upd reach_write (``long``)
     - Witness: a committed step writes more than two words and completes
     - abc bmc3
     - 200
     - not run on this RTL, earlier reached at cycle 159
     - 21 min 54 s (14 min 5 s) earlier
   * - qn_cmd_sb prove
     - Program order, hazards, barriers, release exactly once (10 assertions)
     - abc pdr
     - unbounded
     - limit reached, earlier pass
     - 6 min (1 min 43 s), earlier 8 min 15 s (3 min 53 s)
   * - qn_cmd_sb reach
     - Witness: a dispatch with two live entries after a barrier has completed
     - abc bmc3
     - 20
     - reached
     - 17 s (7 s)
   * - qn_dma_rd prove
     - AR form, no AR for a busy ID, slot life, ring fetch, ring read busy (75 assertions, two per
       slot)
     - abc pdr
     - unbounded
     - pass
     - 43 s (42 s)
   * - qn_dma_rd release
     - Slot release of a watched slot and its induction lemmas (7 assertions)
     - k-induction
     - unbounded
     - pass
     - 1 s (1 s)
   * - qn_dma_rd full
     - The prove task, load accounting and the watched-slot bound
     - abc bmc3
     - 16
     - pass
     - 14 s (15 s)
   * - qn_dma_rd reach
     - Witness: a two-word LOAD_CVT completes after a ring fetch, with another load open
     - abc bmc3
     - 40
     - reached
     - 4 s (5 s)

The qn_dma_rd rows come from ``make -C dv/formal dma_rd``, which ran the four tasks one after the
other on the shared machine in 62 s of wall time. A separate run of the qn_cmd_sb and qn_dma_rd
tasks, two at a time on the shared machine, passed qn_cmd_sb prove in 2 min 58 s (2 min 49 s) and
reached qn_cmd_sb reach in 4 s.

The three tasks that reached the limit got about a third of a core each. enter_two reached frame 141
of 147 after 2 min 20 s of CPU. Run alone afterwards on the same machine, at a load average of 21,
it passed in 3 min 14 s of wall time and 2 min 19 s of CPU. qn_cmd_sb prove and qn_dma_rd prove are the two pdr
tasks that have run into the limit before under load (see Open items). The CPU time of qn_dma_rd
prove is missing because the limit killed its abc process before GNU time could count it.

The simulation copies in qn_upd_formal_chk and qn_dma_rd_formal_chk are bound in every top-level
test (dv/sva/qn_sva.f). With them, ``make test-top-4`` passed 37 of 37 processes on the RTL of this
release, and busy_enable_pulse and ring_size_shrink passed at N = 16 as well.

The k-induction tasks run at depth 2 (norm_one and norm_two), 3 (gate, prove and release) and 8
(progress). We checked that
they can fail: with NORM entering PASS_TWO while a flag is set, the gate task no longer closes, and
with a read slot kept busy after an error on its last beat, a bounded run of the release properties
finds the counterexample at cycle 9. Neither change was committed.

Open items
----------

The COMMIT length is proved only for tables of one or two entries of 16 elements with port stalls of
at most two cycles. Larger tables and longer stalls are checked in simulation against a budget, not
against a proof. The pass 2 tasks reach their depth in one or two minutes of CPU because they start
in pass 2, but a third entry would need another cut and another task. enter_two is the slowest task
of the COMMIT length proof, because its assertion can fire at every cycle of a two-entry pass 1. The
unbounded bounds of the
progress task cover every unit state except the streaming part of the two passes. The bounded
``full`` task of qn_upd_formal.sv, which also checks a COMMIT bound of 400 cycles, does not reach
the first master write in the time we can give it.

The reference outcome of the table check and the gradient check (which words are written, their
count, and H_FLAGS against the expected skip) is checked only by the bounded ``full`` task. The
gate itself does not depend on it, because the ``gate`` task holds for any table and gradient data.

The load accounting of qn_dma_rd and the progress bound of a watched slot hold for 16 cycles only,
which covers about two loads. The simulation copy of the load accounting checks only the completion
order, because matching scratchpad words to loads needs the layout of the formal harness. An
unbounded form is not cheap. abc pdr on the 83 assertions of the ``full`` task proved 71 within three
minutes and then spent the rest of a 15-minute limit on the other 12 without an answer: the
watched-slot bound, the ten load accounting assertions and the last-beat flag of a ring fetch. A
k-induction proof would need lemmas that tie every busy slot to its load and to the beats and words
seen so far, which the harness does not state yet.

``make -C dv/formal ci`` runs 22 tasks. In the CI run of this release on 8 cores all 22 passed in
141 s of wall clock and 512 s of CPU. In the run of the results above, at a load average of 21 to
25, qn_cmd_sb prove, qn_dma_rd prove (abc pdr) and enter_two reached the 360-second limit, with pdr
timing out on single properties and starting them again in a later pass, so the target needs a
machine that is not shared with other heavy jobs.
