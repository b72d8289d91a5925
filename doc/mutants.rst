Mutation testing
================

We check that our tests can see a broken design by planting one-line faults in the RTL and making
sure the tests fail. Every fault is a deliberate test bug. It is applied only to a copy of the
tree under build/mutants/, never to rtl/, and the product has no switch that enables it.

The faults are listed in dv/mutants/mutants.tsv, which is the single record of what was drawn and
how each fault is dealt with. Each run prints its own results. This page explains how the rows
came about and how each survivor was dealt with.

The table
---------

dv/mutants/draw.sh draws 30 lines once, 15 of control logic and 15 of datapath, with at least one
line in each of cmd, dma, spad, dist, array, wb, vec, upd and regs and at most five per unit
while lines of other units are left. The draw uses ``shuf`` with a byte stream derived from a fixed
seed, so the same RTL always gives the same table. The table is committed before the first run.
Rows m31 to m34, m36, m37 and m39 to m59 were written by hand afterwards (see Rows written by
hand), and m35 was drawn later with ``draw.sh --append 1``. So the table holds 58 rows, 31 drawn
and 27 written by hand. m31 to m34 entered the table in the same commit as their first results.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - id
     - m01 to m30 numbered in file and line order, later rows after the last id
   * - unit
     - folder under rtl/ (common and top are units too)
   * - class
     - control or datapath
   * - file, line
     - where the fault goes
   * - old, new
     - the whole trimmed line before and after the change
   * - test
     - the catching test, a make command run from the top of the tree
   * - status
     - blank, ``equivalent`` with the proof, ``waived`` with the reason, or ``open`` with the reason

Each row that is not proved names the shortest test we know that kills it, so a fault of one unit
does not wait for the whole top-level suite. A unit with its own testbench is caught by that
testbench (for example ``make -f dv/unit/spad/Makefile run``). The FP blocks of rtl/common are
caught by the array testbench and the FIFO pointers of qn_fifo_ptr by the DMA testbench. upd has no testbench of its own, so its rows name
single top-level tests (``make -C dv/tb run TEST=conv_layer``). The drawn regs row m20 names the
top-level test regs, and the rows of qn_regs written by hand use the register testbench
(``make -f dv/unit/regs/Makefile run``). The test of a row may be
changed when a shorter one is found. Whoever moves a line or renames a signal on it updates the
line number or the names of its row, and the fault itself stays the same. When the logic of a line
moves to another line, the row moves with it and keeps its fault. A row leaves the table only when
the logic it tests has gone from the RTL. Replacements are added with ``draw.sh --append N``, which
keeps the existing rows, draws half of the new ones from control logic and numbers them after the
last id.

Rows that changed
-----------------

Most moves only renamed signals on the line (m02, m03, m05, m06, m10 to m12, m14, m22, m24, m29
and m30) or shifted its number. Five rows changed more than that, and two left the table for a
time. Every one of them was killed when it changed or left.

.. list-table::
   :header-rows: 1

   * - Row
     - Change
   * - m07, m08
     - The operand unpacking of qn_bf16_mul.v moved into the shared qn_fp_unpack.v, so the same
       fault now hits every unpacker of qn_bf16_mul and qn_fp_mul instead of one operand.
   * - m09
     - The read pointer reset of qn_fifo.v moved into qn_fifo_ptr.v, so it now also hits the
       FIFOs of qn_fifo_rf.
   * - m19
     - The entry tail of the write engine moved into qn_dma_retire.v, which both DMA engines use.
   * - m42
     - When the STATUS.BUSY line gained the DMA flag, its fault was rewritten to turn both ``||``
       into ``&&``. The one-operator fault it had before, on the first ``||``, is m58.
   * - m04
     - Its request load line was rewritten around fetch_on, the row left the table, and m35 was
       drawn in its place. It is back with its fault on the rewritten line
       (``fetch_on && (plan_valid || !request_valid)``, the fetch_on term kept) and is killed by
       the command testbench, both on a_burst_shape and, past assertions, on its own checks.
   * - m38
     - It dropped fetch_on from the request that qn_cmd_fetch offered. The fetch handshake moved
       that gate into qn_dma.v, where the same fault is m44. m57 puts the fault on the take of the
       command side, which is now the other half of the handshake.

Candidate lines
---------------

Every ``.v`` file under rtl/ is read except rtl/include and generated tables. Comments, blank
lines, declarations without an assignment, port connections, ``for`` headers and case labels are
skipped. What remains is a condition of ``if`` or ``case``, the right side of an assignment, or a
continuation line of either, and only that part of the line is changed.

A line is control when it is an ``if`` or ``case`` condition, or when it assigns a signal whose
name contains state, valid, vld, ready, rdy, count, cnt, ptr, busy, done, idle, req, gnt, grant,
ack, full, empty, stall, credit, head, tail, enable, start, last, pending, pop, push, fire, take or
flush, or has en, end or write as a whole word (``wr_en``, ``seq_write_s0``). A stage suffix such
as ``_s2`` is ignored, and a name ending in _data, _tag, _addr or _index is payload
(``vec_done_tag``). Every other line is datapath.

Two kinds of line are left out because they tell us nothing. The reset test of a clocked block
(``if (!rst_n)``) would be caught by every test. Reset values of datapath registers are not
specified, since those registers may be left without reset.

Operators
---------

The fault of a line is the first operator of this list that applies, at its first place in the
line. Operators inside an index or a part select and inside a replication count are not touched,
because the result would rarely build.

.. list-table::
   :header-rows: 1

   * - Old
     - New
   * - ``==``, ``!=``
     - ``!=``, ``==``
   * - ``&&``, ``||``
     - ``||``, ``&&``
   * - ``!x``
     - ``x``
   * - ``~`` (also in ``~&``, ``~|``, ``~^``)
     - removed
   * - ``<``, ``<=``, ``>``, ``>=`` (comparisons)
     - ``<=``, ``<``, ``>=``, ``>``
   * - ``+``, ``-`` (binary)
     - ``-``, ``+``
   * - ``&``, ``|``
     - ``|``, ``&``
   * - ``^``
     - ``~^``
   * - ``<<``, ``>>``
     - ``>>``, ``<<``
   * - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
   * - constant bit index ``x[3]``, ``x[0]``
     - ``x[2]``, ``x[1]``

Rows written by hand
--------------------

The draw only knows the RTL of the day it ran. When a release changes logic that no row covers,
we add a fault by hand for each changed block, picked as a slip we could see ourselves making.
Such a row follows the rules of a drawn one: one line, a deliberate test bug that is applied only
to the copy, and the shortest test that kills it. The replacement need not come from the operator
list, but it must still build. A fault that leaves part of a buffer unread stops Verilator with
UNUSEDSIGNAL under -Wall and counts as no-build.

The ragged weight-gradient pass and the register slots of mode B got these four:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
   * - m31
     - qn_dist_fc_slot.v, column source of a slot lane
     - The bank select is inverted, so a column lane reads its word of the other bank (N + i for a
       record in bank 0, i for one in bank 1).
   * - m32
     - qn_dist_wgrad_walk.v, ``last_pass``
     - ``<`` in place of ``<=``. A pass with exactly a full pass of slots left is not taken as the
       last one, and an empty pass follows it.
   * - m33
     - qn_wb_b.v, slot write of the second group adder
     - A direct vector to the same slot wins over the second adder, which turns the writer
       priority (add2, add1, direct) around.
   * - m34
     - qn_wb_seq.v, ``phase_last``
     - The compare drops the + 1, so no phase of a transposed group without combine counts as
       the last, and the last phase writes all N columns instead of its column count.

All four run their unit testbench at N = 4, which ``make test`` already builds. At N = 16
qn_wb_b has no group adders, and the N = 4 distributor testbench reaches the FC slot banks and
ragged passes in well under a minute. On one job each row took 28 s to 37 s to build and run
against its copy (132 s for the four), and the baseline gains the two N = 4 runs, about 42 s for
the distributor and under a second for the writeback.

The abort that passes a COMMIT, the CTRL writes held off during a soft reset, the ring term of
STATUS.BUSY, the withdrawal of ring fetches when fetching stops or halts, and the soft reset
request that clears ENABLE got these ten:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
   * - m36
     - qn_cmd_dispatch.v, ``step_opening``
     - The abort waits out every barrier, as before this release, so it stops at a COMMIT and
       lands after the decision instead of skipping the step.
   * - m37
     - qn_cmd_fetch.v, ``withdraw_count``
     - The burst record of a request that the DMA drops before AR is never taken back, so the
       fetch unit never becomes idle again.
   * - m39
     - qn_cmd_fetch.v, reset value of ``restore_wait``
     - With ENABLE held across a soft reset, fetching starts from tail 0 before the kept tail is
       written back.
   * - m40
     - qn_cmd_fetch.v, ``tail_moved``
     - Only a tail load holds off the next plan, so a plan right after a tail write starts from the
       old tail.
   * - m41
     - qn_dma_rd.v, ``fetch_issue``
     - A ring fetch waiting in its slot still goes to AR when fetching stops, in the same cycle as
       it is reported withdrawn.
   * - m42
     - qn_regs.v, ``busy``
     - ``&&`` in place of ``||``, so STATUS.BUSY, PERF_CYC and IDLE need the ring term and the busy
       flags of the command processor and the DMA all at once.
   * - m43
     - qn_regs.v, guard of the ENABLE and SOFT_RESET writes
     - The guard tests only the drain flag of the command processor, so a CTRL write in the request
       cycle or during the unit reset and the tail write-back goes through.
   * - m44
     - qn_dma.v, ``fetch_valid``
     - The DMA takes a ring request while fetching is off, so a request loaded before ENABLE fell
       still reaches AR.
   * - m45
     - qn_cmd_fetch.v, ``fetch_run``
     - A halt after a fetch error does not stop fetching, so a request planned before the error
       still reaches AR.
   * - m46
     - qn_regs.v, ENABLE write of CTRL
     - A CTRL write of ENABLE together with SOFT_RESET leaves ENABLE set until the flush cycle, so
       one more ring fetch can start.

m36 runs the top-level test ctrl_abort_commit, because the command testbench accepts an abort
record wherever it comes and so does not check where the abort lands. The other rows run the
command, DMA and register testbenches.

All ten are killed. m37, m39 and m40 fail the restart cases of the command testbench. After a
dropped request m37 dispatches nothing and its soft reset never ends, and m39 and m40 start fetching
at tail 0 instead of the kept tail 12. m42 fails the IDLE, PERF_CYC and STATUS.BUSY checks of the
register testbench, m43 its soft reset checks and m46 its soft_reset_enable case. m36, m41, m44 and
m45 stop first on a checker assertion that states all or part of the mended line again
(a_abort_passes_commit, a_fetch_issue_on, a_ring_withdraw and a_request_on). So we ran their copies
once more with a large ``+verilator+error+limit``, which lets a run go on past failed assertions,
and the tests then fail on their own checks. ctrl_abort_commit finds the step committed (masters
and BF16 copies changed, LS_EXP not lowered), the DMA testbench sees the withdrawn fetch on AR and
its beats in fetch_stop (m41) and withdrawals with no waiting request (m44), and the command
testbench sees a request taken and put on AR after the halt in halt_first and halt_last (m45). On
two jobs each unit row took 7 s to 16 s to build and run against its copy, and m36 took 63 s.

The reduction of the tail and the fetch pointer by the current ring size, the plan hold-off after
a RING_LOG2 write, the masked RING_TAIL read and the three terms of STATUS.BUSY got these ten:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
   * - m47
     - qn_cmd.v, ``cmd_regs_busy``
     - The scoreboard term is dropped, so the flag falls once the last command has left the queue
       while it still runs in its unit.
   * - m48
     - qn_cmd_fetch.v, ``plan_fire``
     - The plan no longer waits for plan_mask to follow a RING_LOG2 write, so in the cycle after
       the write it can start from a tail and count formed with the old ring size.
   * - m49
     - qn_cmd_fetch.v, ``fetch_ptr``
     - The fetch pointer is reduced only when a plan moves it, so after a shrink it keeps its index
       in the larger ring until the next plan.
   * - m50
     - qn_cmd_fetch.v, ``tail_moved`` on a ring size change
     - A ring size change no longer sets tail_moved, so a plan can fire in the second cycle after
       the write from a start registered before the tail was reduced.
   * - m51
     - qn_cmd_fetch.v, tail load
     - The tail loaded by a soft reset is not reduced, so it keeps the index its command had in a
       larger ring until the next edge.
   * - m52
     - qn_cmd_fetch.v, tail hold
     - The tail is not reduced in a cycle without a load, write or beat, so a RING_LOG2 write that
       shrinks the ring leaves it outside the ring.
   * - m53
     - qn_dma_rd.v, set of ``dma_regs_fetch_busy``
     - The flag rises when the DMA takes the request instead of with ARVALID, so a request dropped
       before AR leaves it set.
   * - m54
     - qn_dma_rd.v, clear of ``dma_regs_fetch_busy``
     - The flag falls when the first beat of a ring read is handed over instead of the last.
   * - m55
     - qn_regs.v, ``tail_value``
     - Only the written value is masked, so RING_TAIL returns the processor's tail or the kept
       tail of the larger ring right after RING_LOG2 shrinks it.
   * - m56
     - qn_regs.v, ``busy``
     - The DMA flag is ANDed with the ring term, which the OR already holds, so STATUS.BUSY loses
       the ring reads of the DMA. Dropping the term outright leaves the input unread, which
       Verilator reports as UNUSEDSIGNAL, so the copy would not build.

m47 to m52 run the command testbench, m53 and m54 the DMA testbench and m55 and m56 the register
testbench. The top-level tests ring_size_shrink and busy_enable_pulse reach the same lines, but
the unit testbenches drive them directly and take seconds.

Seven are killed. m55 and m56 fail the register testbench on its own checks. In ring_shrink m55
reads RING_TAIL as 47 instead of 15 right after RING_LOG2 = 4, from the processor's tail and from
the kept tail, and in fetch_busy m56 finds STATUS.BUSY clear with only the DMA flag set, PERF_CYC
short and IDLE raised while BUSY passes from the ring term to the DMA flag. m47, m52, m53 and m54
stop first on a checker assertion that states the mended line again (a_busy_in_flight,
a_tail_in_ring and a_fetch_busy), so we ran their copies once more with a large
``+verilator+error+limit``. The testbenches then fail on their own checks. For m47 the command
testbench finds the flag low with commands in flight in busy_queue and in 23 of the random runs.
For m52 it reads tail 47 after the RING_LOG2 write in shrink and shrink_reset, and shrink then
sees a request outside the ring of 16. The DMA testbench finds the ring read flag set without
ARVALID or an outstanding beat (m53) or clear with beats outstanding (m54), in fetch, fetch_stop,
fetch_stop_blocked, fetch_busy and soak.

m51 is killed by a_tail_in_ring alone. The soft reset loads the tail in its flush cycle, and the
reduction of every other cycle (the line of m52) brings it into the ring at the next edge, so the
tail lies outside the ring for that one cycle. a_tail_in_ring checks in every cycle that the tail
is kept modulo the ring size, as the interface specification requires, and fires there. With
assertions off the command testbench passes, because it compares the tail with the ring only after
each step, and at the top level qn_regs masks cmd_regs_tail wherever it reads it.

m48, m49 and m50 are proved equivalent (see Survivors). On two jobs each row took 11 s to 18 s to
build and run against its copy, 92 s for the ten with the three baselines, and each rerun took 9 s
to 17 s.

Two rows came from the review of the table's history:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
   * - m57
     - qn_cmd_fetch.v, ``fetch_take``
     - The command side counts a request as taken by qn_dma while fetching is off.
   * - m58
     - qn_regs.v, ``busy``
     - ``&&`` in place of the first ``||``, the fault m42 had before its line gained the DMA flag.

m58 fails the register testbench on its own checks (IRQ_STATUS, PERF_CYC and STATUS.BUSY after a
doorbell, 34 errors). m57 stops the command testbench only on a_request_on, which restates the
line, and past assertions every case passes. It is proved equivalent (see Survivors).

The range check of the commit table got this row:

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Fault
   * - m59
     - qn_cmd_shape.v, ``commit_entries``
     - The ENTRIES field is widened with ones instead of zeros, so the decoder checks a table of
       1,793 + ENTRIES words. At ENTRIES 255 the length wraps to zero, and the checked range ends
       at TABLE − 1, which wraps for a table at word 0.

m59 fails the command testbench on its own checks, with no assertion firing. In commit_edges the
design reports SPAD_EXTENT for a legal table of 256 entries at word 0 and misses it for one at
word 5889, and every random run fails too, because the generator draws ENTRIES over its whole
field and often places the table so that it ends on word 6143 or one word past it. At the top
level corner_commit_table fails on a legal one-entry table at word 6143 (at N = 4 and N = 16).

Running
-------

dv/mutants/run.sh first checks that the old text of every row, waived and proved rows included,
is still on its line. A row that does not apply is printed with what its line holds now (and where
the old text went, if it is still in the file), and the run stops with an error before anything is
built. ``run.sh --check`` does only this and takes a second, so run it after moving RTL lines.

Before any fault, the unchanged tree must pass each test involved, otherwise the faults of that test
are reported as not run. This baseline runs in place with its build folders under
``--base-build DIR``. ``make mutants`` points that at the build folder of ``make test``, so the
baseline finds its testbenches already built. Then every row gets its own copy of rtl/, dv/ and sw/
under build/mutants/<id>/tree with the new text on its line, and its test runs against the copy
with ``ROOT`` and ``BUILD`` pointing into it. The proofs start first and the rows of the top-level
testbench next, because they take longest (the proof of m24 15 to 18 minutes on two jobs). A proof
has ``PROVE_LIMIT`` (3600 s by default).

A row marked ``equivalent`` is proved again by dv/mutants/prove.sh instead of a test. Once the proof
passes, its failing variant runs as well (the task ``check`` of the sby script, or <id>_check.eqy
beside the eqy script), and it must fail. A variant that passes, stops with an error, finds no
differing partition or runs past ``CHECK_LIMIT`` (900 s by default) leaves the row unproved, and
so does a proof without a variant.

.. code-block:: sh

   dv/mutants/run.sh --check           # every row still applies
   dv/mutants/run.sh -j 2              # every row
   dv/mutants/run.sh spad wb           # rows of these units
   MUTANT_UNITS="spad wb" dv/mutants/run.sh
   dv/mutants/run.sh m07 m12           # single rows
   dv/mutants/run.sh -t 900 array      # test time limit in seconds

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - killed
     - the test failed, by a mismatch, an assertion or the cycle watchdog
   * - proved
     - a row marked ``equivalent`` passed its proof again, and the failing variant of the proof
       failed
   * - survived
     - the test passed
   * - no-build
     - Verilator or the C++ build failed, which is no kill
   * - timeout
     - the wall-clock limit ran out (1800 s per test by default), which is no kill
   * - line-gone
     - the old text is no longer on its line
   * - unproved
     - a row marked ``equivalent`` failed its proof, its failing variant did not fail, or either
       could not run

The run ends with ``mutants: K killed, P proved, S survived, B no-build, T timeout`` and exits
non-zero when any row survived, timed out, did not build, lost its line, failed its proof or was
not run. Each row leaves its logs in build/mutants/<id>/ and the results in
build/mutants/results.tsv. The object files are kept only for survivors.

Survivors
---------

A survivor gets a new test that kills it, or it is proved equivalent with eqy or SymbiYosys and
its status becomes ``equivalent`` followed by the proof. When the proof shows that the mutated line is
redundant logic, the status says so and the line stays in the RTL. At most two rows may be ``waived``, each with
a reason in the status column. run.sh reports these rows without running them and refuses a table
with more than two waivers. A survivor that has neither a killing test nor a proof yet is marked
``open`` with its reason and stands in the known issues of the README. run.sh still runs it and
reports it, and a kill of an open row is welcome, but its survival does not fail the run.

A first run of the 26 rows that could run left m18 (a stray scratchpad write of the DMA after
reset) among its survivors, and a new assertion in the DMA read engine's checker kills it. The
first full run then killed 23 of the 30 rows and left seven survivors. Two got a new test: m23 (the
record keeping the latest instead of the first fault cause) is killed by the top-level test
review_first_fault, and m08 (subnormal BF16 operands in the multiplier) by the array testbench,
which drives subnormal operands that the top-level tests do not. m27 and m28 were waived at first,
because the registers they change are loaded from each command before any use, and they are now
proved equivalent. m13, m14 and m24 were left open.

m14 lets the preload stream of qn_dist_pre read one more phase than the block has. The results of
that phase are never written, so no output word changes, but the file's own rule is that rows and
phases outside the block get empty preloads without a read. The distributor testbench now follows
every preload through the accumulator to the result it starts, and it fails when a result that is
not written had a non-empty preload. The accumulating OUTER cases with a partial last phase group
kill m14 this way.

m24 changes when a scratchpad read of qn_upd_pass counts as granted. read_valid_pipe only
qualifies ``spad_upd_rd_valid``, and the scratchpad raises that exactly QN_SPAD_RD_LAT cycles after
it grants a port that requests, so the pipeline never changes the outcome. dv/mutants/prove.sh
builds a gold tree (the RTL as it is) and a gate tree (the row applied) and runs eqy on
dv/mutants/eqy/m24.eqy. The design under proof is qn_upd_pass with its pass 2 pipeline
(qn_upd_pass_two) and its shared FP32 units (qn_upd_fpu) inside a small wrapper
(dv/mutants/eqy/qn_upd_pass_env.v) that gives the grant only to a requesting port and raises the
read valid from the grants, as the scratchpad does. The FP blocks are black boxes, which is sound
here because both sides share them. The grant, the read valid and both valid pipelines are kept
out of the name matching so that they stay inside one partition. Without that, eqy sees the read
valid as a free input and cannot prove the walker's entry registers, which is what our first
attempt showed.

Every partition is proved by the sby strategy of eqy with smtbmc and yices at depth 6. We first
used the sat strategy, but with the eqy and Yosys we run it cannot fail a partition that holds
registers. Its base case has no model at all once the gate registers have become ``$anyinit``
cells, and it passed a register loaded with ``a`` against one loaded with ``!a``. The earlier
result of 2,727 passing partitions came from that strategy and showed nothing. With smtbmc all
3,352 partitions pass, so read_valid_pipe is redundant logic. The proof takes about 14 minutes on
two jobs (35 minutes of CPU time). run.sh proves every ``equivalent`` row again in each run, so a
later RTL change cannot leave a stale proof.

The failing variant, dv/mutants/eqy/m24_check.eqy, reads the same two trees with
QN_ENV_FREE_GRANT defined. The wrapper then passes the grant offer on without a request
(``spad_upd_rd_gnt = spad_grant_offer``), so data can come back for a read that was never
requested, and the row is no longer equivalent. Only the six partitions that read read_valid_pipe
are solved (walk_state, entry_grad_base, entry_master_base, entry_copy_base, entry_elements and
entry_eta), and the dummy strategy leaves the others unknown. smtbmc finds entry_elements and
entry_eta not equivalent at step 5. In its trace no request is pending when the read valid rises,
and the gate takes the returned word into the entry registers while gold keeps them. The other
four stay unknown at depth 6. The variant takes about 30 s.

m13 clears the grad flag of the descriptor of a discard group. It is proved equivalent with
SymbiYosys, so the flag of a discard group is redundant logic, and the line stays.

The proof has two parts. The first is read from the RTL. The flag is never read on its way from
qn_dist_conv to the writeback, and it always travels in the same register or queue entry as its
discard bit:

- qn_dist_conv loads grp_desc_grad and grp_desc_discard together, from the same record (the
  ``emit`` and ``emit_discard`` branches at the end of the file), and reads neither.
- qn_dist_conv_path passes both ports only to qn_dist_issue.
- qn_dist_issue packs both into one entry of its info queue (I_GRAD and I_DISCARD) and copies them
  into the descriptor register under the same ``spend``. info[I_GRAD] has no other reader.
- qn_dist selects both with the same ``cv_desc_valid``, and qn_top wires both straight to qn_wb.

So at the port of qn_wb the mutant differs from the RTL only in dist_wb_desc_grad, and only while
dist_wb_desc_discard is set.

The second part is a model check of qn_wb from reset. dv/mutants/sby/qn_wb_grad_miter.sv holds two
copies of qn_wb that share the clock, the reset and every input, except that copy B takes a free
input (free_grad) in place of dist_wb_desc_grad whenever dist_wb_desc_discard is set. The mutant is
the case free_grad = 0. Both copies start in reset, and no other input is constrained, so the
check covers every stream of descriptors, drained vectors, mode B results, vector and update words
and scratchpad grants, including streams that no real producer sends. Every output of the two
copies must agree in every cycle. The seq, combine, transpose, pack and port stages are inside the
check, so it does not rely on reading how they pass the flag on.

Both copies must start from the same state. Registers without a reset start at zero in both, and
the undefined values that Yosys leaves in mapped memories and out-of-range selects are zero in both
too. Other power-up values of those registers are not covered.

The task ``prove`` of dv/mutants/sby/m13.sby runs at N = 4. ABC first proves that the two copies
hold the same value in every register off the flag's path (lcorr, then &scorr) and merges them.
That leaves the flag itself, which may differ between the copies wherever a discard vector can be.
pdr alone did not decide the overflow report in over 10 minutes, so the miter asserts the report
together with the places the flag passes. In each of them (the descriptor queue, the next and
current group of qn_wb_seq, the combine stages, the lines, stages and output of the transpose
store, the word and assembly stages of qn_wb_pack, the port entries, the port queues and the request
registers) the two copies hold the same flag, or past the screen the same overflow bit, unless
the entry belongs to a discard descriptor or to a vector or word that neither writes nor is
transposed.
These are assertions, not assumptions, so they only add to what is proved. pdr proves the whole
property at frame 20 in under 3 seconds, and every other output is merged away before pdr starts.
The task takes about 2 minutes on one core, most of it in Yosys building the AIG.

The task ``check`` gives copy B the free flag on the descriptors that are not discarded and asserts
only the overflow report. bmc3 finds a counterexample at frame 25, so the miter can fail. The task
``prove_n16`` is the same proof at N = 16, where qn_wb_pack has no assembly stage. It passed once
in 21 minutes (twice the latches of N = 4), at frame 18, when the transpose tile store was still
in flops. dv/mutants/prove.sh runs ``prove`` and then ``check``, on the RTL as it is, after
checking that the row still applies.

eqy could not prove this row. It proves each partition by induction from any state, including
queue and pipeline contents that no run reaches. On qn_wb_pack alone every base case to depth 8
passed and every induction step failed, because a stalled stage can hold a word whose flag differs
between the versions and whose write bit is set.

Of the rows written by hand, m31, m32 and m34 are killed. m31 fails the distributor testbench on an
output mismatch of an accumulating FP32 FC_FWD in a random batch. m32 fails it in the first
CONV_WGRAD case, on the fields of a descriptor and then on descriptors past the end of the command.
m34 fails the writeback testbench on writes past the column count of a transposed group.

m33 survives and is waived, the only waived row now that m27 and m28 are proved. The writeback testbench returns the two column credits of mode B as
qn_wb_b does, so a tile takes the vectors of a new column only after its previous column has
drained. By then the second adder has written its last sum into that tile, and within one column
the direct write and the adder writes of a feature fall in different cycles. So no run that keeps
the credit rule has two writers on one slot in one cycle, and the priority among them cannot be
seen. A test cannot kill the row without sending a column that has no credit. A miter of qn_wb_b
under the credit rule, in the way of m13, was tried and is not part of the table. In
one development run ABC's scorr reduced it to constants in 24 minutes, which is too long for CI,
and its harness has not been reviewed, so we do not count it as a proof.

m48, m49 and m50 change how qn_cmd_fetch follows a RING_LOG2 change, and dv/mutants/sby/m48.sby,
m49.sby and m50.sby prove each one equivalent from reset. The three are links to one script,
dv/mutants/sby/qn_cmd_fetch.sby, which takes the row from MUTANT_ID as prove.sh sets it. Their miter
(dv/mutants/sby/qn_cmd_fetch_miter.sv) holds the RTL and a copy with the row applied, which
dv/mutants/sby/mutant.py makes from the table with the line check of prove.sh, and asserts every
output equal in every cycle. It assumes RING_LOG2 in 4 to 16 and ENABLE low in the cycle before a
new ring size shows, in that cycle and in the next, because RING_LOG2 is written only while
ENABLE is 0 and qn_regs loads the two from separate APB writes of at least two cycles each. For
each of the three rows it also assumes the qn_dma rules that beats come only while a burst is
recorded and that only the last burst is withdrawn. abc pdr proves the task prove of each row in about three minutes. The
task check drops the ring rule and fails for every row, so the plan hold-off, the reduction of
fetch_ptr without a plan and the extra tail_moved cycle act only when RING_LOG2 is written with
ENABLE set. They stay in the RTL, so that such a write cannot send a fetch outside the ring.

m27 and m28 set the reset value of walk_row_last and of b_row_ptr in qn_vseq to all ones. Every
command loads both registers when qn_vseq takes it, and the walk reads them only while walk_busy is
set, so their reset values never reach an output. dv/mutants/sby/m27.sby and m28.sby are links to
dv/mutants/sby/qn_vseq.sby, which builds its copy with the row applied through mutant.py as the
script of m48 does. The miter (dv/mutants/sby/qn_vseq_miter.sv) has no assumption at all, not even
on the reset, so every run that starts in reset is covered, and so is a reset at any later cycle.
Registers without a reset (the FIFO storage, the staged group and the outputs to qn_vec) and
undefined values start at zero in both copies. Other power-up values of those registers are not
covered.

The outputs alone are not inductive, because an idle walk can hold two different values in the
changed register for any number of cycles. So the task ``prove`` asserts every output together
with every register of both copies. They must be equal in every cycle, except walk_row_last and
b_row_ptr, which must be equal only while walk_busy is set. smtbmc with bitwuzla proves this by
k-induction at depth 2 in 10 s to 13 s per row. abc pdr on the outputs alone, as for m48, had
proved none of the 17 outputs when we stopped it after seven minutes.

The task ``check`` makes both copies keep the changed register over a command instead of loading
it, and asserts only the outputs. The walk then runs on the reset value, and BMC finds
vseq_cmd_ready differing at step 2 for m27 and a read address differing at step 5 for m28. The
check holds the register rather than dropping its load line, because read_slang reads a register
that is written only under reset as x.

m57 drops fetch_on from the command side of the take, so a request that meets a high fetch_ready
with fetching off counts as taken there. That request is withdrawn in the same cycle anyway, and
the only other effect is a load of taken_size, which is read only when qn_dma reports the
withdrawal of a request it took. qn_dma_rd never raises fetch_ready from its take of a ring fetch
until the last beat or the drop, so no such take can fall between the take and the withdrawal of
the request it holds. The command testbench stops only on a_request_on. Past assertions every case
passes, because the random DMA model raises ready at random but never withdraws, and the directed
cases that withdraw keep ready low while they hold a burst. We proved the row equivalent with the script of
m48, which defines QN_MITER_DMA for m57. The miter then models qn_dma_rd in place of the ring rule
and the burst record rules. A taken request is held until a free issue input puts it on AR, which
is allowed only while fetching is on, or until the first cycle with fetching off drops it.
fetch_withdraw is the drop of the cycle before, beats come only while a ring read is on AR, and
fetch_ready must be low while a request is held. This is weaker than qn_dma_rd, which keeps ready
low until the last beat, and it relies on qn_cmd and qn_dma sharing the unit reset and ENABLE and
on the AXI subordinate answering only ARs that went out. abc pdr proves the task prove in two to
three minutes. The task check drops the ready rule, and bitwuzla finds at step 12 that a
6-command request taken by the mutant copy while qn_dma holds one of 16 gives back 6 queue entries
instead of 16 at the withdrawal, so the next plans differ. The fetch_on term is redundant as long
as qn_dma keeps its ready rule, and the line stays in the RTL.
