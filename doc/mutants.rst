Mutation testing
================

We check that our tests can see a broken design by planting one-line faults in the RTL and making
sure the tests fail. Every fault is a deliberate test bug. It is applied only to a copy of the
tree under build/mutants/, never to rtl/, and the product has no switch that enables it.

The faults are listed in dv/mutants/mutants.tsv, which is the single record of what was drawn and
how each fault is dealt with. Results are read from that table and from the run output, so this
page does not repeat them.

The table
---------

dv/mutants/draw.sh draws 30 lines once, 15 of control logic and 15 of datapath, with at least one
line in each of cmd, dma, spad, dist, array, wb, vec, upd and regs and at most five per unit
while lines of other units are left. The draw uses ``shuf`` with a byte stream derived from a fixed
seed, so the same RTL always gives the same table. The table is committed before the first run.

.. list-table::
   :header-rows: 1

   * - Column
     - Contents
   * - id
     - m01, m02, ... numbered in file and line order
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

A unit with its own testbench is caught by that testbench (for example
``make -f dv/unit/spad/Makefile run``). regs is caught by the top-level test ``regs``, upd by
``conv_layer``, and common and top by the whole default top-level set (``make -C dv/tb tests``).

Rows are never rewritten. A row is removed only when its fault does not build or its line has
gone from the RTL. Replacements are added with ``draw.sh --append N``, which keeps the existing
rows, draws half of the new ones from control logic and numbers them after the last id.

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

Running
-------

dv/mutants/run.sh copies rtl/, dv/ and sw/ to build/mutants/<id>/tree, checks that the old text
is still on its line, puts in the new text and runs the catching test against the copy with
``ROOT`` and ``BUILD`` pointing into it. Before any fault, the unchanged copy must pass each test
involved, otherwise the faults of that test are reported as not run.

.. code-block:: sh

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
   * - survived
     - the test passed
   * - no-build
     - Verilator or the C++ build failed, which is no kill
   * - timeout
     - the wall-clock limit ran out (1800 s per test by default), which is no kill
   * - line-gone
     - the old text is no longer on its line

The run ends with ``mutants: K killed, S survived, B no-build, T timeout`` and exits non-zero
when any row survived, timed out, did not build, lost its line or was not run. Each row leaves its
logs in build/mutants/<id>/ and the results in build/mutants/results.tsv. The object files are kept
only for survivors.

A unit's rows join CI in the change where that unit's own tests first pass, by adding the unit to
the list given to run.sh.

Survivors
---------

A survivor gets a new test that kills it, or it is proved equivalent with eqy or mcy and its
status becomes ``equivalent`` followed by the proof. At most two rows may be ``waived``, each with
a reason in the status column. run.sh reports these rows without running them and refuses a table
with more than two waivers. A survivor that has neither a killing test nor a proof yet is marked
``open`` with its reason and stands in the known issues of the README. run.sh still runs it and
reports it, and a kill of an open row is welcome, but its survival does not fail the run.

The first full run killed 23 rows and left seven survivors. Three got a new test: m18 (a stray
scratchpad write of the DMA after reset) is killed by a new assertion in the DMA read engine's
checker, m23 (the record keeping the latest instead of the first fault cause) by the top-level test
review_first_fault, and m08 (subnormal BF16 operands in the multiplier) by the array testbench,
which drives subnormal operands that the top-level tests do not. m27 and m28 are waived because the
registers they change are loaded from each command before any use. m13, m14 and m24 are open.
