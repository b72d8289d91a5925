Verification
============

Quadrant-NPU is verified against one transaction-level reference model written from the interface
specification by engineers who did not read the RTL. Where the model and the RTL disagree, the
specification decides which one is fixed. A NumPy script computes the same training arithmetic
in float64 as an independent check of both. The hardest units have testbenches of their own, and
everything else is tested at the top level.

Reference model and NumPy script
--------------------------------

The model (dv/model) executes the command ring one command at a time with the exact numerics and
reduction orders of the specification, and it takes the array dimension N as a parameter because
the weight-gradient order depends on it. It tracks which scratchpad words and memory bytes are
known, so that unspecified results (the words of a failed load, for example) are left out of every
comparison. It models registers, interrupts, the health record and every validation rule. It does
not model time, so the performance counters and the exact cycle of an abort are not modelled.
``make -C dv/model run`` checks the model against hand-computed cases, including the sigmoid table
against double precision.

dv/numpy/qn_ref.py computes the convolution, fully connected and bias-gradient passes in float64
from BF16-rounded inputs (ml_dtypes) and checks every dot product of the engine against
K·2^−24·Σ|a·b|, with K the number of terms. ``make -C dv/model crosscheck`` runs it against the
model on random array commands, and the top-level tests conv_fwd_fp32, conv_random, outer,
conv_bwd_large_k, conv_wgrad, conv_wgrad_ragged, conv_wgrad_ragged_random, fc_fwd and fc_bwd run
it on the RTL. The bound holds for any summation order, so it is the same at N = 16 and N = 4. A
test whose checker script cannot be read fails.

dv/numpy/qn_train.py trains the train200 network (two 3×3 convolutions and two fully connected
layers, see dv/tb/qn_train.h) in float64 from the same BF16 weights and data. The engine's loss at
every step must be within 10% of the NumPy loss at that step, and the NumPy loss must at least halve
over the 200 steps, so that the comparison shows learning. On the RTL at N = 16 the largest
deviation is 2.66%, and on the reference model alone (``make -C dv/tb modelcheck``) it is 2.7% at
N = 16 and N = 4.

The step tests, corner_mode_switch and corner_kernel_map also check every array result against
qn_ref.py. A weight gradient accumulated with ACC over several images is checked against the sum
over those images. A missing script, interpreter or module fails the test.

Top-level testbench
-------------------

dv/tb drives qn_top from C++. It plays firmware on APB, system memory on AXI and runs the model on
the same memory image and command stream. The AXI memory answers after 200 cycles, stalls every
channel at random from a seeded generator, returns read data out of order and interleaved across
IDs, and injects SLVERR or DECERR by address range. It checks the manager side of the protocol.
Every run starts from random register contents (+verilator+rand+reset+2), has a cycle watchdog
and is built with the bound SystemVerilog checkers of dv/sva and ``--assert``. After the engine goes
idle, every memory byte the model knows in the regions a test stores to is compared, and so are the
error, ring, step, loss-scale and health registers and the health records. The tests are listed in
dv/tb/README.md.

The harness loads the sigmoid table of rtl/vec/qn_sigmoid_table.vh into the model before every test
and fails when it cannot, because the model leaves sigmoid results unknown without it. A few tests
need internal timing. dv/tb/qn_tb.vlt makes the write ports of qn_spad (wr_req, wr_gnt, wr_addr)
public, so the skip latency tests take the cycle of the scratchpad write that first sets a health
flag straight from the port.

Reset at time 0
~~~~~~~~~~~~~~~

The RTL carries no initial values and no simulator branches, so the testbench sets up the power-on
state itself. Verilator applies an asynchronous reset only on its falling edge, never as a level,
while the flops of every seed start random. Before the first assertion of rst_n the harness
therefore does the following, without a clock:

1. It drives rst_n high and evaluates the model.
2. It deposits 2'b11 into the ``sync`` register of both qn_rst_sync instances of qn_rst_ctrl
   (public through dv/tb/qn_tb.vlt), so that core_rst_n and unit_rst_n start released.
3. It pulses rst_n low and high once. The pulse resets the core flops and the hold flop of
   qn_rst_ctrl, which gates the unit synchronizer input and also starts random.

The first real assertion of rst_n then falls on both synchronizer inputs and reaches every flop
behind them as an edge, as a level-sensitive reset does in silicon. A new synchronizer in qn_top
must be added to the deposit in dv/tb/tb_top.cpp. Without the deposit, regs failed during reset on
seeds 1, 2, 4, 5, 7 and 8 (a_bready_reset of qn_dma_wr_chk and the PE checkers fired), because a
synchronizer that starts at 0 gives the flops behind it no edge until the first clock. No unit testbench instantiates qn_rst_sync or
qn_rst_ctrl.

We ran these tests at N = 4 after the change, on one build with the bound checkers, two runs at a
time:

===================== ===== =================================
Test                  Seeds Result
===================== ===== =================================
regs                  1-8   pass
conv_layer            1-8   pass
soft_reset            1-8   pass
hard_reset            1-8   pass
corner_reset_commit   1-8   pass
===================== ===== =================================

Random command streams
~~~~~~~~~~~~~~~~~~~~~~

The stream tests (dv/tb/tests_stream.cpp) write a legal mixed command stream from a seed. Every
command kind appears: loads and stores with row and plane strides and with conversion, the three
convolutions with random shapes, padding and ACC, FC_FWD, FC_BWD, OUTER, every vector operation,
steps with random commit tables, and array commands of different modes back to back. The generator
keeps a tag per scratchpad word (BF16, FP32, mask, table) so that inputs hold sensible data, and it
places half of the outputs on recently used words, so loads, stores and compute commands meet
on overlapping hulls and the scoreboard order decides the result. The AXI latencies, stalls and
interleaving change between segments.

A stream runs in segments of 30 commands. At the end of a segment the whole scratchpad arena and the
masters are stored, the engine goes idle and we compare memory, the registers, the health records
and irq with the model, so a wrong word is found in the segment that wrote it. About a third of the
array results, up to twelve a test, are also stored and checked against dv/numpy/qn_ref.py. The
fault streams add malformed commands, loads of non-finite and oversized values, MSE_GRAD with a
scale that trips the overflow check, bad commit table entries, a failing record slot, SLVERR and
DECERR on loads and stores, and ring fetch errors between segments, which are cleared with
HALT_CLEAR.

Memory traffic within a segment is checked in ring order. Half of the stores land on or next to
beats that the stream stored or reloaded a few commands earlier, and most reloads read such beats,
so one beat is often written several times and read back while older stores to it are still in
flight. The masters of a COMMIT are sometimes stored before it and again after it to the same
beats, and a slice of the arena is sometimes stored early to its audit place, which the audit
writes again at the end of the segment. The specification makes every command take effect in ring
order, so the last store to a beat decides its contents and a load sees every older store. The AXI
memory of the testbench applies overlapping writes of one ID in the order it accepted them, as AXI
requires, and the model therefore knows the final value of every beat. Within one command the
specification leaves the order open. A store whose rows or planes overlap in memory names some
beats twice, and those beats become unknown to the generator (the model forgets them unless both
values agree). The summary line of a stream gives the number of beats stored again and
reloaded within a segment, for example 281 and 78 in stream_mixed_a with seed 1.

stream_reset_a and stream_reset_b end half of their segments with a soft reset. We wait for idle,
push a tail of two to eight loads, stores, array and vector commands, sometimes with a STEP_BEGIN or
a whole COMMIT among them, and write CTRL.SOFT_RESET 0 to 4000 cycles later. The model then runs the
tail commands before the RING_TAIL that the reset leaves and takes the soft reset, and we compare
registers, irq and memory before firmware skips the rest of the tail. The outputs of the tail become
unknown to the generator. A segment that ends inside a step has the step abandoned, which sets the
pending-fault flag. The reset never meets an older command of the segment, because the model has
already run those. In the runs below 262 of 487 soft resets dropped part of their tail, and 8 came
while a COMMIT was running. stream_memory_a and stream_memory_b spend another third of their
commands on stores and reloads, the second with transfer errors inside steps and soft resets.

A load or store that fails outside a step is recorded in ERR_INDEX when it completes (see Error
completions in the interface specification), so a younger malformed command can be recorded before
it, while the model records faults in ring order. After such a transfer error the streams start no
other fault until the next STEP_BEGIN, COMMIT or the end of the segment. Behind a load or store that
fails inside a step the engine may run younger commands that were dispatched before it completed.
The model marks every word and beat those commands write as unknown, and the generator takes no
later input or commit table from them, so it still knows the outcome of every COMMIT it compares.
stream_case_load_error_in_step and stream_case_store_error_in_step check that such a step skips with
its cause recorded and the masters unchanged. stream_case_partial_overlap runs an ADD whose output
starts 40 words above an input it partly overlaps. Every output word of such a command is
unspecified, so only the registers, the other words and the absence of stray writes are compared.

The runs below were made with the final generator and model, one process per test and seed. On
the shared development machine stream_reset_a takes 38 s at N = 4 and 42 s at N = 16 with seed 1,
and stream_memory_b 26 s and 30 s.

.. list-table::
   :header-rows: 1

   * - Tests
     - N
     - Seeds
     - Result
   * - stream_mixed_a, stream_mixed_b, stream_mixed_c, stream_faults_a, stream_faults_b,
       stream_faults_c, stream_faults_d
     - 4
     - 1
     - 7 of 7 pass
   * - stream_reset_a, stream_reset_b, stream_memory_a, stream_memory_b
     - 4
     - 1 and 11 to 16
     - 28 of 28 pass
   * - stream_memory_b, stream_reset_b, stream_faults_a
     - 4
     - 17 to 44
     - 84 of 84 pass
   * - stream_memory_b, stream_reset_b, stream_mixed_a, stream_faults_a
     - 16
     - 1 and 2
     - 8 of 8 pass
   * - stream_memory_b, stream_reset_b, stream_reset_a, stream_memory_a
     - 16
     - 3 to 5
     - 12 of 12 pass
   * - stream_soak_reset
     - 4
     - 1 to 8
     - 8 of 8 pass, 754,188 to 878,473 cycles
   * - stream_soak, stream_soak_step_errors
     - 4
     - 1
     - 2 of 2 pass
   * - stream_case_mixed_responses, stream_case_load_error_in_step,
       stream_case_store_error_in_step, stream_case_partial_overlap,
       stream_case_fault_in_pending_step
     - 4
     - 1
     - 5 of 5 pass

Earlier states of the same generator ran 156 more test and seed pairs at N = 4 (seeds 1 to 10).
One failed. stream_faults_a with seed 8 issued a poisoned load whose beats cross from the SLVERR
half of the poison block into the DECERR half, and the engine recorded DECERR where the model
expected SLVERR. The specification leaves the order of the bursts of one command open, so either
cause is correct, and the model now leaves ERR_INDEX, ERR_CAUSE and the first-fault cause of the
step open for such a command. stream_case_mixed_responses keeps the case. No engine bug was found.

To show that the streams see the order of writes to memory, we ran stream_memory_a and
stream_mixed_a with seed 1 on a copy of the testbench whose AXI memory lands overlapping writes
of one ID in a random order. Both failed on memory mismatches, stream_memory_a in its first
segment (113 bytes) and stream_mixed_a after 86,926 cycles (87 bytes). This copy is not part of
the repository.

Register reads
~~~~~~~~~~~~~~

A read samples its register at the edge that ends the APB setup phase (see Registers in the
interface specification). The APB driver of the testbench (dv/tb/qn_apb.h) takes PRDATA and PSLVERR in the access
phase and runs transfers back to back, two cycles each, so the setup phase of a read follows the
access phase of the transfer before it. Most register tests read after the engine has settled and do
not depend on the sampling edge. regs_perf does. It clears the counters in the middle of a
convolution and expects the three reads right behind the clear to return 0, 2 and 4, the values of
their setup cycles.

regs_read_setup and regs_read_access place hardware updates next to the sampling edge and take
their expected values from that rule alone:

* An idle ABORT raises ERROR a fixed number of edges after the write. We measure that number through
  irq, which follows the cause by one cycle, and start an IRQ_STATUS read so that ERROR is set at the
  edge that starts its setup cycle (seen), at the edge that ends it (not seen) or at the edge that
  ends its access cycle (not seen).
* PERF_CYC_LO reads 0 in the cycle after a CLEAR and counts every busy cycle during a convolution,
  so a read started k edges after the clear returns k, and the next read two cycles later k + 2.
* A read right behind a write of IRQ_ENABLE, or behind a W1C of IRQ_STATUS, returns the new value.

The upper-half copy of a _LO read is not checked at the top level, because no test counts past
2^32 and every _HI register reads 0. The register unit testbench (dv/unit/regs) covers that carry.

.. list-table::
   :header-rows: 1

   * - Tests
     - RTL
     - N
     - Seeds
     - Result
   * - regs_read_setup, regs_read_access, regs_perf
     - before the registered read
     - 4 and 16
     - 1
     - 0 of 3 pass at either N (a read sees ERROR set at the end of its setup cycle, and the
       counters read one higher)
   * - regs, regs_collide, regs_irq, regs_held
     - before the registered read
     - 4 and 16
     - 1
     - 4 of 4 pass at either N
   * - regs_read_setup, regs_read_access, regs_perf, regs, regs_collide, regs_irq, regs_held
     - registered read
     - 16
     - 1
     - 7 of 7 pass
   * - regs_read_setup, regs_read_access, regs_perf
     - registered read
     - 16
     - 2 to 5
     - 12 of 12 pass
   * - regs_read_setup, regs_read_access, regs_perf, regs, regs_collide, regs_irq, regs_held
     - registered read
     - 4
     - 1
     - 7 of 7 pass
   * - regs_read_setup, regs_read_access, regs_perf
     - registered read
     - 4
     - 2 to 5
     - 12 of 12 pass
   * - The default list (``make -C dv/tb tests ARRAY_DIM=N``)
     - registered read
     - 4 and 16
     - 1
     - 66 of 66 processes pass at either N

STATUS.BUSY and the ring size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

busy_enable_pulse checks STATUS.BUSY, IDLE and PERF_CYC around a short ENABLE pulse. It sets
CTRL.ENABLE over one unfetched NOP and clears it again 0, 1, 2 and more idle cycles later, at read
latencies of 20, 12 and 64 cycles, until three pulses at each latency have issued a ring fetch.
STATUS is read back to back from the cycle after the clearing write. When no ring fetch went out,
every one of these reads must return BUSY 0, IRQ_STATUS must hold IDLE alone, and PERF_CYC may
count no more than the cycles between the two writes. When one did, BUSY may stay set while its
beats come back to be discarded, but it must fall once, and RING_TAIL must keep the index of the
NOP. Every pulse ends with ENABLE set again, and the NOP must then be fetched from the beat of
RING_TAIL and run as in the model. The indices cross the wrap of the ring.

The test answers every AR at once, so the first fetch comes with 2 idle cycles at every latency.
Its AR is accepted one edge after the clearing write, because it was raised at the edge at which
ENABLE falls and cannot be withdrawn under AXI (README, Known issues). busy_enable_pulse notes that
fetch and still checks BUSY, IDLE, PERF_CYC and RING_TAIL around it. ring_fetch_enable_edge runs the
same pulses and counts the fetch as a failure, so it is left out of the default list.

ring_size_shrink runs a LOAD and 46 NOPs in a ring of 64 commands, clears ENABLE and sets RING_LOG2
to 4. RING_TAIL must then read 15 (47 mod 16), as in the model, and four STOREs written at indices
15, 0, 1 and 2 must run once each. Every ring fetch must lie in the 256 bytes of the smaller ring,
and the first must start at the beat of index 15. Every slot of the large ring holds an unknown
opcode, so a fetch from a stale slot records OPCODE. The shrink is repeated after an idle soft
reset with the tail at 44, and after a soft reset that drops a STORE waiting behind a slow LOAD
(RING_TAIL restored to 59 with seed 1).

The bound checkers below follow the same rules in every cycle of every top-level test.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker
     - Check
   * - a_busy_ring_read
     - qn_top_chk
     - STATUS.BUSY is set while a ring read is on AXI, from ARVALID until two cycles after its last
       R beat, whether its beats are queued or discarded.
   * - a_fetch_busy
     - qn_dma_rd_chk
     - dma_regs_fetch_busy is set exactly while a ring AR is valid, while the read has beats
       outstanding and in the two cycles after its last R beat.
   * - a_fetch_last_handed
     - qn_dma_rd_chk
     - The last ring beat is handed to qn_cmd exactly two cycles after its R beat.
   * - a_fetch_busy_open
     - qn_dma_rd_formal_chk
     - The simulation copy of the ring read busy property that the qn_dma_rd prove task proves
       (doc/formal.rst, Read slots).
   * - a_busy_queued
     - qn_cmd_chk
     - cmd_regs_busy is set in the cycle after commands are queued from a ring beat.
   * - a_busy_in_flight, a_busy_offered
     - qn_cmd_chk
     - cmd_regs_busy is set while the scoreboard holds a command and while a command is offered to
       a unit.
   * - a_tail_in_ring
     - qn_cmd_fetch_chk
     - The tail of the fetcher lies in the ring, except in the cycle in which RING_LOG2 changes.
   * - a_plan_in_ring
     - qn_cmd_fetch_chk
     - A burst is planned only from a start inside the ring.
   * - a_request_in_ring
     - qn_cmd_fetch_chk
     - Every beat of a ring request, the last one included, lies in the ring at the current base and
       size.
   * - a_in_order
     - qn_cmd_chk
     - Commands retire in ring order, with the expected index taken modulo the current ring size.

The runs below use ``make -C dv/tb tests`` with the tests in DEFAULT_TESTS. For the RTL before a
change, RTL_ROOT points at an export of rtl and dv/sva of main at the commit named.

.. list-table::
   :header-rows: 1

   * - Tests
     - RTL
     - N
     - Seeds
     - Result
   * - busy_enable_pulse, ring_size_shrink
     - this release
     - 4 and 16
     - 1 to 5
     - 10 of 10 pass at either N
   * - ring_fetch_enable_edge
     - this release
     - 4 and 16
     - 1 to 5
     - 0 of 5 pass at either N, with 3 failed checks in every run (the fetch at 2 idle cycles, once
       per latency)
   * - busy_enable_pulse
     - 20e5a87, before the three-term BUSY
     - 4
     - 1
     - Fails with 12 failed checks. Without a ring fetch BUSY reads 1 one cycle after the clearing
       write (and three cycles after it with 1 idle cycle), and PERF_CYC counts 4 and 6 cycles for
       at most 2 and 3.
   * - ring_size_shrink
     - 20e5a87, before the fetch tail was reduced
     - 4
     - 1
     - Fails on a_request_in_ring at the first ring request after the shrink
   * - ring_size_shrink
     - bda7263, before the RING_TAIL read was reduced
     - 4
     - 1
     - Fails on RING_TAIL, which reads 0x2f for 0xf

Targets
-------

The customer's figures are measured by these tests. sigmoid_sweep (about 100 s at N = 16),
util_step and train200 are long runs and are left out of the default list.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - How it is measured
   * - STEP_SKIPPED within 64 cycles of the last gradient write (the specification asks for 16)
     - skip_latency, skip_latency_wgrad
     - From the qn_spad write of the word holding the non-finite or oversized value to the cycle
       STEP_SKIPPED is set, for a gradient from CONV_BWD, from the vector unit, from a load inside
       a step and for an overflow. The value is placed in the last lane of the command's last word.
   * - Sigmoid within 1e-6 and its derivative within 2e-6 of double precision
     - sigmoid_sweep
     - 131,073 FP32 inputs on [−16, 16] in steps of 2^−12 through SIGMOID and SIGMOID_BWD (with an
       upstream gradient of 1), also bit-exact against the model.
   * - At least 75% array utilization over a training step
     - util_step
     - PERF_MAC / (N² × PERF_CYC) over one step of a 16-to-16 channel 3×3 layer on 32×32 maps at
       mini-batch 16 (forward, MSE gradient, weight gradient, backward data, COMMIT) with the
       default 200-cycle memory latency.
   * - 200 training steps track NumPy
     - train200
     - The loss tolerance above, plus bit-exactness against the model.
   * - CONV_BWD at K = 5 and 7 at least 80% of the CONV_FWD rate of the same layer
     - perf_conv_bwd_large_k
     - PERF_MAC / (N² × PERF_CYC) of each command run alone, on a 16-to-16 channel layer on 32×32
       maps with 'same' padding. The 3×3 CONV_BWD rate must also stay within 0.02 of its value
       before the transposer rework.

Two tests run whole training steps. step_conv trains a 16-to-16-channel 3×3 layer on two 32×32
images in bands of 8 rows, with CONV_WGRAD accumulating the kernel gradient over every band of
both images, and commits the kernel and the bias in one COMMIT. step_fc trains a pair of fully
connected layers on two batches of 8 images and takes the weight gradients from OUTER. Both check
the stored FP32 masters against the model and every BF16 copy against the rounding of its master.
The corner tests take the customer's requirements one at a time, for example a NaN in the last
lane of the last gradient word of a step, or rst_n asserted while COMMIT runs.

Utilization over a training step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

util_step reached 79.2% at N = 16 with seed 1, so the step meets the 75% target with 4.2 points to
spare (``make -C dv/tb run TEST=util_step ARRAY_DIM=16``, PASS, bit-exact against the model). The
step took 535,257 busy cycles (PERF_CYC) for 108,576,768 active MACs (PERF_MAC). That MAC count is
exactly 48 passes of 16 × 16 × 94² products, because a 3×3 window with padding 1 has 94 valid taps
in each dimension of a 32-wide map. The simulation took about four minutes of wall clock on the
loaded machine.

The test samples PERF_MAC at every idle poll (about every 40 cycles), counting from the clear
of the counters to the engine going idle. Every pass has the same MAC
count, so the samples show which pass owns each interval and where the array waits. An interval
straddling two passes is charged to one of them, so each figure is good to within about 50 cycles
a pass.

.. list-table::
   :header-rows: 1

   * - Interval
     - Cycles
     - Share of the step
     - Per image
   * - CONV_FWD passes (95.5% utilization inside them)
     - 148,048
     - 27.7%
     - 9,253
   * - CONV_WGRAD passes (86.1%)
     - 164,274
     - 30.7%
     - 10,267
   * - CONV_BWD passes (95.5%)
     - 148,048
     - 27.7%
     - 9,253
   * - Array idle after CONV_FWD (target load, MSE_GRAD)
     - 38,456
     - 7.2%
     - 2,404
   * - Array idle after CONV_WGRAD
     - 2,280
     - 0.4%
     - 143
   * - Array idle after CONV_BWD (output store, next image load), 15 gaps
     - 24,016
     - 4.5%
     - 1,601
   * - Array idle before the first pass and after the last (COMMIT, final stores)
     - 10,208
     - 1.9%
     -
   * - Total
     - 535,334
     - 100%
     -

Padding caps a pass at 94²/96² = 95.9%, and CONV_FWD and CONV_BWD come within 0.4 points of it.
CONV_WGRAD needs about 1,000 cycles more a pass than the forward pass. PERF_BUSY (466,152 cycles,
87.1% of PERF_CYC) agrees with the sum of the passes. If the array never waited between passes, the
same passes would give 92.1%. The largest loss is therefore the array idle time after CONV_FWD,
where the weight gradient waits for MSE_GRAD, followed by the wait after CONV_BWD. In the stream
the load of the next image follows the store of the current output.

Shortening util_step
~~~~~~~~~~~~~~~~~~~~

The test cannot be made much shorter without changing what it measures. Of its 536,478 simulated
cycles, 535,334 lie inside the measured step, and the loads before it take about 1,100. The
mini-batch of 16 is part of the target, and a smaller map or fewer images would change the
padding loss and the share of the step spent between passes. The test stays in the long list.

Command rates
~~~~~~~~~~~~~

The perf tests (dv/tb/tests_perf.cpp) run one command at a time on an idle engine. We clear the
counters, push the command, wait for idle and read PERF_CYC, PERF_BUSY and PERF_MAC, so PERF_CYC
covers the command from the doorbell to the last result, ring fetch included. The rate is
PERF_MAC / (N² × PERF_CYC), and PERF_MAC must equal the products whose input lies inside the map.
Every result is stored and compared with the model and with dv/numpy/qn_ref.py. The tests are
outside the default list. The figures below are from seed 1
(``make -C dv/tb run TEST=<test> ARRAY_DIM=<N>``) on the RTL before the registered APB read. We
ran perf_fc_step again after that change. At N = 16 every figure was the same, and at N = 4 only
the PERF_CYC of a few commands moved by a few cycles, because the random memory stalls fell
differently on the ring fetches.

perf_conv_bwd_large_k runs CONV_FWD and CONV_BWD of a 16-to-16 channel layer on 32×32 maps with
padding (K − 1) / 2 on every edge, so both have the same active MACs (2,262,016 at K = 3,
6,071,296 at K = 5 and 11,505,664 at K = 7). At N = 16 the backward pass falls behind as the
kernel grows, and at K = 7 it reaches only 63% of the forward rate, so the test fails until the
kernel transposer is reworked. At N = 4 the two passes keep the same rate up to K = 5, and at
K = 7 the backward pass reaches 83% of the forward rate, so the test passes there.

.. list-table::
   :header-rows: 1

   * - N
     - K
     - CONV_FWD cycles
     - CONV_FWD rate
     - CONV_BWD cycles
     - CONV_BWD rate
     - CONV_BWD / CONV_FWD
   * - 16
     - 3
     - 9,560
     - 0.924
     - 9,720
     - 0.909
     - 0.984
   * - 16
     - 5
     - 25,938
     - 0.914
     - 29,552
     - 0.803
     - 0.878
   * - 16
     - 7
     - 50,516
     - 0.890
     - 79,782
     - 0.563
     - 0.633 (fails, 0.8 required)
   * - 4
     - 3
     - 147,753
     - 0.957
     - 148,269
     - 0.954
     - 0.997
   * - 4
     - 5
     - 409,897
     - 0.926
     - 410,113
     - 0.925
     - 0.999
   * - 4
     - 7
     - 803,103
     - 0.895
     - 972,373
     - 0.740
     - 0.826

The 3×3 floor is the measured CONV_BWD rate less 0.02, which gives 0.889 at N = 16 and 0.934 at
N = 4. With seed 2, on the RTL with the registered APB read, every rate at N = 16 came within
0.001 of the table and the test failed at K = 7 in the same way. The test took 392 s at N = 16 and 809 s at N = 4 on the shared machine.

perf_conv_wgrad runs CONV_WGRAD with 16 output channels on 32×32 maps with the same padding. The
customer gave no target, so the test only asks for a rate above zero besides the bit-exact
gradient. Every pass costs at most one sweep of the map, including a ragged last pass (more than N
slots, not a multiple of N), as described in the microarchitecture document, section Rate of ragged
passes. At N = 16 the 3-channel 3×3 case is one ragged pass that fills 27 of the 64 slots, so it
still runs at about half the rate of the 5×5 case. At N = 4 both 3-channel cases end with a ragged
pass. The figures come from ``make -C dv/tb run TEST=perf_conv_wgrad`` with ARRAY_DIM=16 and
ARRAY_DIM=4, seed 1.

.. list-table::
   :header-rows: 1

   * - CIN
     - K
     - MACs
     - Cycles at N = 16
     - Rate at N = 16
     - Cycles at N = 4
     - Rate at N = 4
   * - 3
     - 3
     - 424,128
     - 4,655
     - 0.356
     - 34,144
     - 0.776
   * - 3
     - 5
     - 1,138,368
     - 6,389
     - 0.696
     - 84,950
     - 0.838
   * - 8
     - 3
     - 1,131,008
     - 6,401
     - 0.690
     - 84,882
     - 0.833
   * - 8
     - 5
     - 3,035,648
     - 14,861
     - 0.798
     - 220,374
     - 0.861
   * - 24
     - 3
     - 3,393,024
     - 17,359
     - 0.764
     - 237,088
     - 0.894
   * - 24
     - 5
     - 9,106,944
     - 42,757
     - 0.832
     - 643,584
     - 0.884

The test took 49 s at N = 16 and 290 s at N = 4, the model build not included.

perf_fc_step runs the array and vector commands of two fully connected steps without COMMIT: a
256-64-16 network on 16 images and the shapes of step_fc (32-32-16 on 8 images). The first layer of
the larger network has 16,384 weights, which fill the master region, so no COMMIT fits beside the
second layer. FC_BWD runs once with BF16 output and once with FP32 output on the same operands, and
both OUTER commands add into a loaded FP32 gradient. The step figure is the sum of the PERF_CYC of
its commands with the BF16 FC_BWD. Each command alone pays for its ring fetch and the drain to
idle, about 270 to 340 cycles at the default memory latency, so we also give the array time (the
sum of PERF_BUSY).

.. list-table::
   :header-rows: 1

   * - Command
     - 256-64-16, N = 16
     - 32-32-16, N = 16
     - 256-64-16, N = 4
     - 32-32-16, N = 4
   * - FC_FWD, first layer (BF16)
     - 1,638 / 1,305
     - 470 / 141
     - 16,675 / 16,401
     - 797 / 526
   * - RELU
     - 390 / 0
     - 281 / 0
     - 393 / 0
     - 281 / 0
   * - FC_FWD, second layer (FP32)
     - 440 / 101
     - 400 / 61
     - 1,313 / 1,039
     - 551 / 270
   * - MSE_GRAD
     - 291 / 0
     - 279 / 0
     - 291 / 0
     - 279 / 0
   * - FC_BWD, BF16 output
     - 427 / 158
     - 344 / 90
     - 2,009 / 1,745
     - 711 / 449
   * - FC_BWD, FP32 output
     - 458 / 184
     - 355 / 90
     - 2,016 / 1,745
     - 712 / 449
   * - RELU_BWD
     - 378 / 0
     - 288 / 0
     - 377 / 0
     - 288 / 0
   * - OUTER with ACC, second layer
     - 578 / 259
     - 526 / 207
     - 1,735 / 1,464
     - 993 / 727
   * - OUTER with ACC, first layer
     - 2,992 / 2,672
     - 640 / 318
     - 23,889 / 23,612
     - 1,683 / 1,411
   * - Step with BF16 FC_BWD
     - 7,134 / 4,495
     - 3,228 / 817
     - 46,682 / 44,261
     - 5,583 / 3,383

Each cell gives PERF_CYC / PERF_BUSY. FP32 output costs FC_BWD 31 cycles at N = 16 in the larger
step, 0.43% of the step and 0.58% of its array time, and 11 cycles (0.34%) in the step_fc shapes,
with no extra array time. At N = 4 it needs no extra array time, and its PERF_CYC differs from
that of the BF16 command by 7 cycles or less either way, which is the spread of the ring fetch.

In the array a FC_FWD block reduces over the features, so a command of fewer than 4N features has blocks shorter
than 4N slots. To see how long they wait, we run the same FC_FWD with 4N and 8N features. The
difference of the two gives the array time of 4N features, the rest of the 4N command is fixed,
and a shorter command should take the fixed part plus its share of the 4N time. At N = 16 only the
step_fc shapes have such blocks (32 features). The first layer took 141 PERF_BUSY cycles against
181 at 64 features and 342 at 128, which is 41 cycles above the expected 100.5, and the second
layer took 61 cycles against an expected 62. The short blocks therefore wait 41 cycles, 1.27% of
that step and 5.02% of its array time. The larger step has no block under 64 features, and at N = 4
(blocks of 16 slots) neither step has one. The test took 51 to 101 s at N = 16 and 62 s at
N = 4.

Weight gradient with a ragged last pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CONV_WGRAD works through its S = CIN·K² slots in passes of 4N. A last pass of more than N slots is
reduced in position order like a full pass, and only a last pass of at most N slots is split into
the four phases (interface specification, Convolution weight gradient). We call the last pass
ragged when it holds more than N slots and not a multiple of N. For example, 3 input channels at
K = 3 give one pass of 27 slots at N = 16, and a full pass and one of 11 slots at N = 4, while
24 channels at K = 3 give 216 = 3·64 + 24 slots at N = 16. At N = 4 an even K never gives a
ragged pass, because S is then a multiple of 4.

conv_wgrad_ragged (dv/tb/tests_wgrad_ragged.cpp) runs a directed list chosen for the build's N.
At N = 16 it holds S = 17, 18, 27, 45, 50, 63, 88, 152 and 216, and at N = 4 last passes of 5, 6,
9, 10, 11, 13, 14 and 15 slots. Both lists have COUT 16 and COUT off the 16-channel tile (7, 18,
20, 21 and 36), cases with and without ACC, maps from 8×8 to 32×32, and a 32-row map in four bands
of 8 output rows chained with ACC, as step_conv does. A split last pass and one of whole blocks are
kept as controls. The last two cases at each N are streamed: their loads, commands and stores go
into the ring together, so a command with ACC reads C right behind the command that wrote it, and
a case of one band runs twice. conv_wgrad_ragged_random draws twelve shapes (K 1 to 6, CIN up to
48 with S up to 192, COUT 1 to 40, maps up to 32×32, random padding, edges, ACC and bands), throws
away fifteen in sixteen of the shapes whose last pass is not ragged, streams half of them and
draws the AXI latencies and stall rates anew for every case.

Every command is checked in three ways:

* The gradient is stored with 16 FP32 words before it and 2·4N words after it and compared with
  the model byte for byte. C and the words around it are loaded with random FP32 values first,
  also without ACC, so a write past the gradient or a read of C without ACC shows.
* Every dot product is checked by dv/numpy/qn_ref.py, starting from the value the command found
  at C. The checks of a test run in one Python process at its end.
* PERF_MAC must equal the number of products whose input lies inside the map. PERF_CYC, PERF_BUSY
  and the rate PERF_MAC / (N² × PERF_CYC) are printed without a limit.

A command that is not streamed runs alone on an idle engine between a counter clear and the
counter reads, at the memory latency of its case (200 cycles in the directed test). The directed
test moves its operands at a latency of 20 cycles to save time. The counters of a streamed case
cover the whole stream with its loads and stores.

The inputs have exponents from 2^−6 to 2^6, so a change of summation order almost always changes
a sum. In one case at each N the first error channel is all −0 and the last input channel is
non-negative, so those slots must give −0, and a padding tap added as +0 would give +0.

To make sure the checks can fail, we changed the model in three ways and ran the tests against
the unchanged RTL. With the slots of a ragged pass past its last multiple of N reduced in phases,
every ragged directed case failed when run alone (14 at N = 4 and 16 at N = 16, the streamed ones
included), the two controls passed at either N and the random test failed at its first case at
either N. The other two changes were run at N = 4 only, before the streamed cases were added. With
those slots started empty under ACC, both tests failed at their first ACC case. With every padding
tap of a ragged pass added as +0, the directed test failed at its signed-zero case and the random
test passed. The model was restored afterwards. The streamed cases aim at an ordering fault of the
RTL, such as a command reading C before the one ahead of it has written it. A change of the model
cannot imitate that, so we have not shown that they find one.

Both tests pass on the current RTL with seed 1 at N = 16 and N = 4. With a load average of about
22 on 8 cores, conv_wgrad_ragged took 31 s of wall clock (29 s user) at N = 16 and 16 s (15 s
user) at N = 4, and conv_wgrad_ragged_random 20 s (19 s user) at N = 16 and 13 s (13 s user) at
N = 4. When ``make -C dv/tb tests`` ran the two side by side at N = 16, the directed test took
70 s (37 s user) and the random one 55 s (24 s user). Seeds 2 to 5 of both tests at N = 4 and seeds 2 and 3 of the random test at
N = 16 pass as well. conv_wgrad_ragged is in the default list at both N. conv_wgrad_ragged_random
is in the default list at N = 4 and in the long list at N = 16.

The tables give the directed cases. A banded or streamed case gives the sums over its commands,
and the PERF_CYC of a command moves by a few cycles between runs with the stalls of its ring
fetch. At N = 16 the single ragged pass of 17 or 18 slots runs at 0.060 to 0.071, and the 32×32
map in four bands takes 11,080 cycles against 8,871 for the whole map. The random shapes ran at
0.000 to 0.235 at N = 16 (12 of 12 ragged, the lowest with 60 products) and at 0.133 to 0.558 at
N = 4 (10 of 12 ragged).

At N = 16:

.. list-table::
   :header-rows: 1

   * - Case
     - Shape
     - Slots (last pass)
     - PERF_MAC
     - PERF_CYC
     - Rate
   * - 0
     - CIN 2 COUT 16 H 8 W 8 K 3 PAD 1 EDGE 0xf
     - 18 (18, ragged)
     - 15,488
     - 1,009
     - 0.060
   * - 1
     - CIN 2 COUT 20 H 16 W 16 K 3 PAD 1 EDGE 0xf ACC
     - 18 (18, ragged)
     - 84,640
     - 5,021
     - 0.066
   * - 2
     - CIN 3 COUT 16 H 32 W 32 K 3 PAD 1 EDGE 0xf
     - 27 (27, ragged)
     - 424,128
     - 8,871
     - 0.187
   * - 3
     - CIN 3 COUT 16 H 32 W 32 K 3 PAD 1 EDGE 0xf ACC, 4 bands
     - 27 (27, ragged)
     - 424,128
     - 11,080
     - 0.150
   * - 4
     - CIN 5 COUT 16 H 12 W 12 K 3 PAD 1 EDGE 0x5 ACC
     - 45 (45, ragged)
     - 81,920
     - 1,719
     - 0.186
   * - 5
     - CIN 5 COUT 20 H 16 W 16 K 3 PAD 1 EDGE 0xf, signed zeros
     - 45 (45, ragged)
     - 211,600
     - 4,799
     - 0.172
   * - 6
     - CIN 2 COUT 16 H 16 W 16 K 5 PAD 2 EDGE 0xf ACC
     - 50 (50, ragged)
     - 175,232
     - 2,843
     - 0.241
   * - 7
     - CIN 2 COUT 20 H 12 W 12 K 5 PAD 2 EDGE 0xa, 2 bands
     - 50 (50, ragged)
     - 88,360
     - 2,942
     - 0.117
   * - 8
     - CIN 24 COUT 16 H 8 W 8 K 3 PAD 1 EDGE 0xf
     - 216 (24, ragged)
     - 185,856
     - 1,913
     - 0.380
   * - 9
     - CIN 24 COUT 36 H 8 W 8 K 3 PAD 1 EDGE 0xf ACC
     - 216 (24, ragged)
     - 418,176
     - 5,329
     - 0.307
   * - 10
     - CIN 22 COUT 16 H 10 W 10 K 2 PAD 1 EDGE 0x9
     - 88 (24, ragged)
     - 127,072
     - 1,801
     - 0.276
   * - 11
     - CIN 38 COUT 20 H 8 W 8 K 2 PAD 0 EDGE 0x0 ACC
     - 152 (24, ragged)
     - 148,960
     - 2,821
     - 0.206
   * - 12
     - CIN 17 COUT 20 H 16 W 16 K 1 PAD 0 EDGE 0x0 ACC
     - 17 (17, ragged)
     - 87,040
     - 4,793
     - 0.071
   * - 13
     - CIN 7 COUT 16 H 8 W 8 K 3 PAD 1 EDGE 0xf
     - 63 (63, ragged)
     - 54,208
     - 1,019
     - 0.208
   * - 14
     - CIN 16 COUT 20 H 8 W 8 K 1 PAD 0 EDGE 0x0 ACC
     - 16 (16, split)
     - 20,480
     - 879
     - 0.091
   * - 15
     - CIN 2 COUT 16 H 8 W 8 K 4 PAD 1 EDGE 0xf
     - 32 (32, whole blocks)
     - 21,632
     - 655
     - 0.129
   * - 16
     - CIN 5 COUT 20 H 8 W 8 K 3 PAD 1 EDGE 0xf ACC, 2 bands, streamed
     - 45 (45, ragged)
     - 48,400
     - 5,130
     - 0.037
   * - 17
     - CIN 24 COUT 16 H 8 W 8 K 3 PAD 1 EDGE 0xf, streamed
     - 216 (24, ragged)
     - 371,712
     - 7,812
     - 0.186

At N = 4:

.. list-table::
   :header-rows: 1

   * - Case
     - Shape
     - Slots (last pass)
     - PERF_MAC
     - PERF_CYC
     - Rate
   * - 0
     - CIN 3 COUT 16 H 16 W 16 K 3 PAD 1 EDGE 0xf, signed zeros
     - 27 (11, ragged)
     - 101,568
     - 13,416
     - 0.473
   * - 1
     - CIN 3 COUT 18 H 12 W 12 K 3 PAD 1 EDGE 0xf ACC, 2 bands
     - 27 (11, ragged)
     - 62,424
     - 10,392
     - 0.375
   * - 2
     - CIN 5 COUT 16 H 12 W 12 K 3 PAD 1 EDGE 0x5 ACC
     - 45 (13, ragged)
     - 81,920
     - 8,870
     - 0.577
   * - 3
     - CIN 7 COUT 21 H 8 W 8 K 3 PAD 1 EDGE 0x6
     - 63 (15, ragged)
     - 58,800
     - 7,316
     - 0.502
   * - 4
     - CIN 5 COUT 16 H 16 W 16 K 1 PAD 0 EDGE 0x0 ACC
     - 5 (5, ragged)
     - 20,480
     - 8,614
     - 0.149
   * - 5
     - CIN 6 COUT 18 H 12 W 12 K 1 PAD 0 EDGE 0x0
     - 6 (6, ragged)
     - 15,552
     - 6,220
     - 0.156
   * - 6
     - CIN 1 COUT 16 H 32 W 32 K 3 PAD 1 EDGE 0xf
     - 9 (9, ragged)
     - 141,376
     - 34,138
     - 0.259
   * - 7
     - CIN 1 COUT 20 H 32 W 32 K 3 PAD 1 EDGE 0xf ACC, 4 bands
     - 9 (9, ragged)
     - 176,720
     - 44,108
     - 0.250
   * - 8
     - CIN 10 COUT 7 H 16 W 16 K 1 PAD 0 EDGE 0x0 ACC
     - 10 (10, ragged)
     - 17,920
     - 4,562
     - 0.246
   * - 9
     - CIN 14 COUT 20 H 8 W 8 K 1 PAD 0 EDGE 0x0
     - 14 (14, ragged)
     - 17,920
     - 3,040
     - 0.368
   * - 10
     - CIN 1 COUT 16 H 16 W 16 K 5 PAD 2 EDGE 0xf ACC
     - 25 (9, ragged)
     - 87,616
     - 13,520
     - 0.405
   * - 11
     - CIN 3 COUT 18 H 8 W 8 K 5 PAD 2 EDGE 0xf
     - 75 (11, ragged)
     - 62,424
     - 9,380
     - 0.416
   * - 12
     - CIN 4 COUT 18 H 8 W 8 K 1 PAD 0 EDGE 0x0 ACC
     - 4 (4, split)
     - 4,608
     - 998
     - 0.289
   * - 13
     - CIN 6 COUT 16 H 8 W 8 K 2 PAD 1 EDGE 0x9
     - 24 (8, whole blocks)
     - 21,600
     - 2,652
     - 0.509
   * - 14
     - CIN 3 COUT 18 H 8 W 8 K 3 PAD 1 EDGE 0xf ACC, 2 bands, streamed
     - 27 (11, ragged)
     - 26,136
     - 6,687
     - 0.244
   * - 15
     - CIN 7 COUT 16 H 8 W 8 K 3 PAD 1 EDGE 0xf, streamed
     - 63 (15, ragged)
     - 108,416
     - 13,859
     - 0.489

Training run against NumPy
~~~~~~~~~~~~~~~~~~~~~~~~~~

train200 (``make -C dv/tb run TEST=train200 ARRAY_DIM=16``) passed on the RTL with seed 1. The
200 steps took 8,413,342 cycles (about 42,050 a step) and 92 minutes of wall clock on a machine
shared with other builds. The registers checked against the model at every 20th step and the
86,400 bytes of memory compared with it at the end all matched. The engine's loss
tracks the NumPy loss within 2.66% at every step (largest at step 187, tolerance 10%), and the
NumPy loss falls from 0.0354 to 0.0095 over the run. A second run after the renames and splits of
the distributor, the update unit and the command processor gave the same cycle count and the same
losses at every printed step. The later split of the vector unit and the weight-gradient renames
were checked by the unit testbenches and shorter top-level tests only.

.. list-table::
   :header-rows: 1

   * - Step
     - Engine loss
     - NumPy loss
   * - 0
     - 0.0354349
     - 0.0354314
   * - 40
     - 0.0247559
     - 0.0247520
   * - 80
     - 0.0205916
     - 0.0205698
   * - 120
     - 0.0166462
     - 0.0165838
   * - 160
     - 0.0117182
     - 0.0117824
   * - 199
     - 0.00976945
     - 0.00953325

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Folder
     - What it checks
   * - PE array and FP blocks
     - dv/unit/array
     - FP32/BF16 arithmetic against C++ float, mode A blocks, idle slots, preloads and drain order,
       mode B trees, at N = 4 and N = 16
   * - Command processor
     - dv/unit/cmd
     - Every validation cause with its ring index, RAW/WAR/WAW ordering against an independent hull
       check, barriers, discard up to COMMIT, fetch errors, abort, soft reset, a RING_TAIL or
       RING_BASE write while a ring fetch is still outstanding (its late beats must be dropped),
       cmd_regs_busy when ENABLE falls with a burst planned, offered, or taken and dropped before
       AR (busy_plan_1 to busy_plan_6, busy_drop) and when the last beat is queued (busy_queue),
       a RING_LOG2 write that shrinks the ring under the tail, alone and before a soft reset
       (shrink, shrink_reset), and COMMIT tables over the whole ENTRIES field, ending on the last
       data word or one word past it (random runs and commit_edges)
   * - DMA
     - dv/unit/dma
     - Strided loads and stores with and without conversion, 4 KiB splits, 32 outstanding reads,
       16 outstanding writes, errors mid-burst, the load/store interlock, health records, and
       dma_regs_fetch_busy against the AXI ports in every phase, with a ring read held on AR, one
       raised as fetching stops and one dropped before AR (fetch_busy)
   * - Distributor
     - dv/unit/dist
     - CONV_FWD, CONV_BWD, CONV_WGRAD, OUTER, FC_FWD and FC_BWD against the formulas, with models
       of the array in both modes, of the combining and transposing writeback and of the mode B
       column buffers and credits, and the mode switch rules in any command order, at N = 4 and
       N = 16. dv/unit/dist/sweep.py runs single commands of random shape under random stall
       rates. A case fails its watchdog after 400,000 cycles (6,400,000 at N = 4) without a new
       MAC, so slow legal shapes such as CONV_BWD with K = 16 run to the end. At N = 16 the
       16-channel 32×32 layer runs forward and backward with K = 3, 5 and 7 without stalls, and
       CONV_BWD must reach 95% of the CONV_FWD rate at K = 3 and 80% at K = 5 and 7. CONV_WGRAD
       must take at most one sweep of the map a pass, with the bound of the microarchitecture
       document (section Rate of ragged passes).
   * - Scratchpad, vector path
     - dv/unit/spad, dv/unit/vec
     - Arbitration and latency, every vector operation
   * - Register file
     - dv/unit/regs
     - Reset values, access types, PSLVERR on unmapped and unaligned offsets, every interrupt cause,
       the counters, the same-cycle outcomes of the interface specification, STATUS.BUSY, PERF_CYC
       and IDLE held by dma_regs_fetch_busy alone, across ENABLE falling and across the last beat
       (fetch_busy), and the RING_TAIL read after RING_LOG2 shrinks the ring, also for the tail kept
       over a soft reset (ring_shrink). The command processor, the DMA flag and the update unit are
       played by the testbench.
   * - Writeback
     - dv/unit/wb
     - Random descriptors in row order, combine, transpose and both, BF16 and FP32, partial rows,
       columns and phases, row and column tiles at N = 4, random and frozen grants, screening and
       completions, at N = 4 and N = 16. Expected words come from the descriptor rules in the
       testbench. The drain rate with every grant given must be at least 0.99 vectors a cycle, and
       0.95 for transposed groups. Mode B (FC_BWD) word columns are mixed in among the mode A
       commands: BF16 and FP32, ACC, partial columns of 1 to 16 features and images, one to four
       neuron groups at N = 4, headers and words at C within their credits, and grants slowed to
       5 and 10 percent so that the column queue fills. The testbench adds the group sums as
       ((T0 + T1) + (T2 + T3)) and then the word at C. With every grant given, a column without
       ACC must write at least 0.99 words a cycle from its first word to its last. Most runs start
       the vectors of a FC_BWD command at least 4·log2 N + N + 1 cycles after those of the previous
       one, which is the distributor's own gap. Two runs drop that gap. The first sends pairs of
       FC_BWD commands in which the older one ends in the group adders and the younger one has
       fewer neuron groups and 1 to 16 features, so that at N = 4 some pairs finish two columns in
       the same cycle. Its columns must also write at least 0.99 words a cycle. The second mixes
       random FC_BWD shapes among mode A commands with stalled ports. The bound checker of qn_wb_b
       follows the headers and vectors at its ports and requires the tile-full flag of a column to
       rise exactly 1, QN_FADD_LAT + 1 or 2·QN_FADD_LAT + 1 cycles after its last vector (for one,
       two, and three or four groups), and the N = 4 run fails if two columns finish in the same
       cycle fewer than 3 times (seed 11 gives 5). A younger mode A command may complete before an older FC_BWD command, because the
       mode B fence waits for every mode A fence the writeback has been promised, and that is the
       only reordering accepted.
   * - Writeback tile store
     - dv/unit/wbt
     - qn_wb_transpose alone against a C++ transpose of its input rows: wide and combining
       transposed groups, passed vectors between them, the next group filling the lines the
       previous one has just read, random en and in_valid gaps, and a full-rate run of
       back-to-back groups that must leave no gap at the output, at N = 4 and N = 16. A directed
       test of qn_ram_rf checks write and read back, reads and writes of different words in one
       cycle, and read data held while re is low

Backward data rate by kernel size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table gives the array utilization of the 16-channel layer on 32×32 maps with padding
(K − 1)/2 at N = 16, as printed at the end of ``make unit-dist-16``. The cases run without
stalls. With the testbench's default stalls (70% read grants) CONV_BWD reaches 93.9%, 91.3% and
80.1% at K = 3, 5 and 7, against 95.6%, 92.6% and 89.5% for CONV_FWD.

.. list-table::
   :header-rows: 1

   * - K
     - CONV_FWD
     - CONV_BWD
     - CONV_BWD / CONV_FWD
   * - 3
     - 95.6%
     - 94.1%
     - 98%
   * - 5
     - 92.6%
     - 91.5%
     - 99%
   * - 7
     - 89.5%
     - 88.7%
     - 99%

Simulation speed
----------------

The N = 16 top level simulates at about 2,500 to 3,900 cycles per second on one core of the
development machine, measured by the speed test (``make -C dv/tb run TEST=speed``) on eight
full-map forward convolutions. train200 takes about 42,000 cycles a step, so its 200 steps take
about 45 minutes, and it runs outside the default CI list.

Synthesis and layout
--------------------

The OpenROAD flow on ASAP7 runs one unit at a time from the top Makefile and is not part of CI.
syn/constraint.sdc sets the 1.876 ns clock and gives every input and output half a cycle, so a unit
run at its own ports cannot close a path that goes from an input port straight to an output port.
We keep such paths out of the units for that reason. ``make synth`` stops after synthesis and times
the netlist without wires, and ``make pnr`` runs through detailed routing and reports the slow (WC)
and fast (BC) corners.

Synthesis
~~~~~~~~~

Yosys reads the RTL with its own Verilog front end and synthesizes hierarchically. A module without
parameters keeps its boundary when it is above the platform's keep size of 1,000 NAND2
equivalents. A parameterized module is flattened into its parent, because the flow's keep step
does not recognize the renamed copies Yosys makes of it, so most units are mapped by ABC in one
piece. qn_pe is kept by name, so the PE is mapped once and instantiated 256 times. We do not use the slang front end
here because it turns every instance into a module of its own, and ABC then mapped all 256 PEs one
by one.

``make synth`` ends with ``make synth-timing``, which times the netlist at the slow corner (SS, RVT,
NLDM) against syn/constraint.sdc with an ideal clock and no wires. Synthesis leaves some nets with
thousands of loads on one gate (the array's mode bit drives 2,049 pins), which would swamp every
other path. The script therefore caps the fan-out at 16 and lets the resizer buffer the netlist
before placement (``repair_design -pre_placement``), which is roughly what placement will do. It
reports the worst setup slack before and after buffering and the worst path overall, between
registers, from an input and to an output.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after buffering
     - Area (µm²)
     - Unit run, unbuffered / buffered (ps)
     - Inside the top (ps)
     - Entering from other units (ps)
   * - qn_array
     - 1,287,597
     - 158,589
     - +591 / +554
     - +701
     - +663
   * - qn_cmd
     - 76,268
     - 10,058
     - +247 / +187
     - +350
     - +914
   * - qn_dist
     - 644,768
     - 95,732
     - +297 / +301
     - +382
     - +274
   * - qn_dma
     - 88,167
     - 13,320
     - +439 / +461
     - +723
     - +533
   * - qn_regs
     - 3,975
     - 577
     - +361 / +307
     - +1,062
     - +709
   * - qn_rst_ctrl
     - 26
     - 4
     - +828 / +829
     - +1,718
     - +1,672
   * - qn_spad
     - 78,428
     - 98,386
     - −579 / −671
     - +1,242
     - +702
   * - qn_upd
     - 42,094
     - 5,681
     - +80 / +19
     - +383
     - +484
   * - qn_vec
     - 265,593
     - 37,455
     - +313 / +250
     - +435
     - +1,094
   * - qn_vseq
     - 42,275
     - 5,877
     - +462 / +418
     - +939
     - +620
   * - qn_wb
     - 297,013
     - 45,024
     - +347 / +341
     - +510
     - +280

``make synth UNIT=qn_top ARRAY_DIM=16`` gave every figure of the table, on the RTL of this
release. It synthesizes each unit once with its own flow run (the PE mapped once and instantiated
256 times), buffers its netlist as described above and writes it out, maps the top's own logic
with the units as black boxes (no cells, because qn_top is wiring), and then times the stitched
design in one OpenSTA run against syn/constraint.sdc. Inside the top the unit ports are internal
pins, so every path between units is timed whole, from register to register. "Inside" is the worst
register-to-register path within the unit, and "entering" the worst path that starts in another
unit, the release of the reset from qn_rst_ctrl included. The areas of qn_spad and qn_dist contain
their SRAM macros (32 and 2 of fakeram7_256x256). Units that take no parameter from the top are
synthesized once, at N = 16, and serve every size. On two threads the stitched run took 5 minutes
and the eleven unit runs, one after another, about an hour, of which qn_dist took 15 minutes
(Yosys 10.5 minutes and 1.9 GB). The reset release reaches every unit with at least +663.3 ps
(into a set pin of the PE tag pipe of qn_array) and qn_regs with +1,608.4 ps.

No path of the top fails at the slow corner with an ideal clock and no wires. The worst path
between units is the scratchpad grant path at +274 ps: a read request register of the FC
sequencer, the address select of qn_dist_read (360 ps), the bank hash, the bank arbiters and the
grant OR of qn_spad (578 ps), and the next state of the convolution preprocessor (646 ps). The
ten worst paths between units all cross qn_spad this way. The grant slack of each requester is

.. list-table::
   :header-rows: 1

   * - Requester
     - Grant path slack (ps)
   * - qn_dist
     - +274
   * - qn_wb
     - +280
   * - qn_upd
     - +484
   * - qn_dma
     - +533
   * - qn_vseq
     - +620

The unit run of qn_spad still shows −671 ps, because there the path runs from an input port to an
output port against two half-cycle budgets. The +274 ps at the top is what is left for the wires
to and from the 32 macros of the scratchpad and for clock skew. If layout shows it short, a
balanced grant OR saves about 100 ps and requesters that register their bank number save the hash
(about 180 ps).

The writeback stall enable, from the port-queue flags and the tile-store occupancy to the combine
adder registers, has +941 ps at N = 16, so it needs no skid buffers. The worst path from a top
input has +307 ps and the worst to a top output +732 ps. The buffered figures leave out wire delay,
and every path that crosses the array runs on nets that will be long after placement.

``make synth UNIT=qn_top ARRAY_DIM=4`` builds the 4×4 top the same way, with qn_regs, qn_dist,
qn_array and qn_wb synthesized at N = 4 (1,121,349 cells, about 2 minutes for the stitched run).
On the RTL of this release its worst path between units is again the scratchpad grant path into
qn_dist (+288.4 ps), the worst inside a unit +349.7 ps (qn_cmd), and the writeback stall enable
has +1,070.2 ps. These are the netlists of the
gate-level checks below.

Yosys used to merge the replicated fan-out registers of qn_array, so the mode bit drove 2,049
pins. Each copy now sits in a process of its own marked keep, which opt_merge leaves alone, and
the largest load of any array flop is 36 at N = 16.

qn_dist needed 35 minutes of Yosys time when it was last run alone. Its FC slot buffers used to be
read with a word number computed per lane across the whole 8 kbit buffer, which gave 48 shifters
of 8,192 bits and kept ABC busy past 80 minutes. A slot lane only ever reads word i or N + i, and
a preload lane word 2i or 2i + 1, so each lane now picks one of two words.

Reset release
~~~~~~~~~~~~~

The rst_n port of qn_top asserts asynchronously and is released through the two synchronizers of
qn_rst_ctrl, so syn/constraint.sdc cuts it in qn_top and qn_rst_ctrl alone. Every other unit takes
its rst_n and unit_rst_n from a synchronizer flop, so the SDC gives those ports the budgets of a
data input, and the recovery and removal checks of the flop reset pins (RESETN and SETN of
DFFASRHQNx1_ASAP7_75t_R) are timed in every unit run and layout. ``make synth-timing`` buffers the
reset nets like any other net and fails when one of them keeps more than 16 loads. The stitched
top timing ends paths at the reset pins as well and prints the worst recovery slack into each unit.

At N = 4 (``make synth UNIT=qn_top ARRAY_DIM=4``) the release of unit_rst_n reaches the nine units
behind it with +720.1 ps to +733.5 ps, the worst into a set pin of a scratchpad bank arbiter, and
core_rst_n reaches qn_regs with +1,608.4 ps. The unit_rst_n output of qn_rst_ctrl is one INVx1
that drives the first buffers of all ten units and takes 792 ps of that path, because the unit
run of qn_rst_ctrl sees no load on its output. A layout of the top would buffer this net.
Removal is not checked in the stitched run, which times the slow corner only.

Layout of the register file
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr UNIT=qn_regs`` took the register file with its registered APB read data through the
whole flow at 533 MHz from the RTL of this release, with the reset ports timed as described in
Reset release above, and ``make pnr-corners`` read the figures from the final database with its
extracted parasitics.

.. list-table::
   :header-rows: 1

   * - Result
     - Figure
   * - Cells and area
     - 4,979 cells, 608 µm²
   * - Routing
     - every net routed (4,952 signal nets), 0 router DRC violations
   * - Setup slack (WC / BC)
     - +390.3 ps / +685.9 ps
   * - Hold slack (WC / BC)
     - +57.1 ps / +33.9 ps
   * - Core reset release (WC)
     - recovery +731.6 ps, removal +57.1 ps
   * - Peak memory, run time
     - 3.7 GB in detailed routing, 11 minutes for the whole flow on two threads

A register file with a combinational read also routed with no violation but missed setup by
525.8 ps on the input-to-output path that synthesis showed.

Layout of the update unit
~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr UNIT=qn_upd`` took the update unit, with its shared FP32 units and four-word buffers,
through the whole flow from the RTL of this release, with the reset ports timed as described in
Reset release below. ``make pnr-corners`` read the figures from the final database with its
extracted parasitics.

.. list-table::
   :header-rows: 1

   * - Result
     - Figure
   * - Cells and area
     - 42,591 cells, 5,573 µm²
   * - Routing
     - every net routed (41,052 signal nets), 0 router DRC violations after detailed routing
   * - Setup slack (WC / BC)
     - +83.9 ps / +634.6 ps
   * - Hold slack (WC / BC)
     - +62.5 ps / +27.1 ps
   * - Reset release, rst_n and unit_rst_n (WC)
     - recovery +937.8 ps and +706.4 ps, removal +87.0 ps and +88.3 ps
   * - Peak memory, run time
     - 13.7 GB in detailed routing on eight threads, 58 minutes for the whole flow

The earlier runs of the unit, before its FP32 units were shared, reached 74,523 cells after global
route and did not fit the router in memory.

Layout of the vector sequencer and the reset controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr UNIT=qn_vseq`` and ``make pnr UNIT=qn_rst_ctrl`` took the two units through the whole
flow at 533 MHz from the RTL of this release, and ``make pnr-corners`` passed on both. The cell
counts leave out the fill and tap cells of the final report. The reset figures were read from the
final database with its parasitics by the asynchronous path group of OpenSTA. In qn_rst_ctrl
rst_n itself is a false path by syn/constraint.sdc, so its figures are for the synchronizer flops.

.. list-table::
   :header-rows: 1

   * - Result
     - qn_vseq
     - qn_rst_ctrl
   * - Cells and area
     - 41,295 cells, 5,964 µm²
     - 42 cells, 6 µm²
   * - Routing
     - every net routed (41,548), 0 router DRC violations
     - every net routed (45), 0 router DRC violations
   * - Setup slack (WC / BC)
     - +481.7 ps / +696.1 ps
     - +723.4 ps / +841.9 ps
   * - Hold slack (WC / BC)
     - +70.7 ps / +37.0 ps
     - +67.0 ps / +27.5 ps
   * - Reset (WC)
     - recovery +732.2 ps and removal +98.8 ps from rst_n
     - recovery +1,774.9 ps and removal +72.5 ps inside the synchronizers
   * - Peak memory, run time
     - 14.7 GiB in detailed routing on eight threads, 46 minutes
     - 1.0 GiB, 2 minutes on two threads

Sign-off of a layout
~~~~~~~~~~~~~~~~~~~~

``make pnr`` ends with ``make pnr-corners``, which runs syn/pnr_corners.tcl on the final database.
It counts the router's DRC violations from 5_route_drc.rpt, counts the signal nets with two or more
pins and no wire, and reads the worst setup and hold slack at WC and BC with the extracted
parasitics, each sorted by slack across path groups. The target fails when a report or a corner's
paths are missing, when any count is above zero or when any slack is negative, and it keeps the
exit status of the script. On a qn_rst_ctrl layout made with a 200 ps clock (WC setup −87.3 ps) the
target exits with an error, as it does with 6_final.spef or 5_route_drc.rpt removed, with a DRC
report of seven violations and with two wires destroyed. The target before this release printed
the same figures and exited 0 on the 200 ps layout.

``make elab`` also fails when an output port shares a net with an asynchronous reset, which is how
axi_bready used to be driven.

Gate-level simulation
---------------------

``make gls`` runs two checks on synthesized netlists, outside CI. The first starts the netlist
from X in Icarus with the ASAP7 cell models and checks that reset brings every control output to
a known value. The second runs top-level tests of dv/tb with the netlist in Verilator, compared
against the model and NumPy as usual. A missing netlist, cell model, macro model, testbench or
tool fails the target, and so does any Yosys, Icarus or Verilator error. The simulations have zero
delay and the netlist has no clock tree yet, so they check the logic of synthesis and the reset
values, not timing.

The top is checked as a set of ten parts. By default they come from the stitched synthesis of the
top in the same BUILD (``make synth UNIT=qn_top ARRAY_DIM=<N>``), which leaves a buffered netlist
(1_3_buffered.v) for every unit and a glue netlist of qn_top with the units as black boxes.
qn_rst_ctrl and qn_vseq are synthesized as units of their own, but they sit directly in qn_top and
have no part of their own here, so their netlists join the glue netlist in the part qn_top. The
files are read from the results folder of each synthesis run under ``$(BUILD)/flow``:

.. list-table::
   :header-rows: 1

   * - Part
     - Files
     - Parameter set by the RTL parent, at N = 4
   * - qn_top
     - 1_2_yosys_glue.v of qn_top_n4, 1_3_buffered.v of qn_rst_ctrl_n16 and of qn_vseq_n16
     - ARRAY_DIM = 4
   * - qn_regs
     - 1_3_buffered.v of qn_regs_n4
     - MAC_W = 5
   * - qn_dist, qn_array, qn_wb
     - 1_3_buffered.v of qn_dist_n4, qn_array_n4 and qn_wb_n4
     - N = 4
   * - qn_cmd, qn_dma, qn_spad, qn_vec, qn_upd
     - 1_3_buffered.v of the unit at N = 16
     - none

The units without an array parameter synthesize the same logic at every N, so the flow makes them
once, at N = 16, and their netlists serve the top at every size. qn_regs, qn_dist, qn_array and
qn_wb are synthesized at the size of the top. The qn_regs run at N = 4 is given MAC_W = 5 by the
flow, which is the width qn_top derives for 16 MACs, and its dist_regs_macs port has 5 bits.

For example, ``make synth UNIT=qn_top ARRAY_DIM=4`` followed by ``make gls UNIT=qn_top
ARRAY_DIM=4`` runs both checks on all ten parts. The gate-level target never starts a synthesis.
If any of the files above is missing it names the file and fails. ``NETLIST_DIR=<dir>`` overrides
the flow and takes every part from <dir>/<part>.v, in which case qn_top.v must also contain
qn_rst_ctrl and qn_vseq. Parts named in ``RTL_PARTS`` stay RTL, which lets us check a partial set
(``RTL_PARTS="qn_dist qn_wb"``). ``GLS_TARGET=prepare`` stops once the netlists are ready for the
simulators and ``GLS_TARGET=xstart`` after the X start. With ``UNIT=qn_upd`` or another unit the
netlist comes from ``NETLIST=``, by default the 1_2_yosys.v of that unit's own synthesis run, and
every other part stays RTL.

Preparing the netlists
~~~~~~~~~~~~~~~~~~~~~~

dv/gls/prepare_netlist.tcl reads the files of each part with the cells and macros as black boxes
from their liberty files and writes the part back as one file for both simulators. It rejects clock gates, latches and scan
flops, whose liberty files give no function. Synthesis keeps submodules under their RTL names,
and the same name can come from two parts (qn_fp_add in qn_upd and in qn_vec) or from RTL, so every
submodule gets the part name as a prefix (qn_upd__qn_fp_add, qn_top__qn_vseq). The part itself keeps its name and
gets back the parameters of the table above, because both simulators reject a parameter that a
module does not declare. A netlist port whose width differs from the RTL port it replaces fails the
target, so a qn_regs netlist of another N is caught. The target also fails unless the qn_array
netlist holds ARRAY_DIM² PEs. It counts the generate scopes of the PEs (g_col[0].g_row[0].u_pe),
because Yosys keeps each PE as a qn_pe instance of that name while the buffered netlist is flat and
only carries the name as a prefix of the PE cells.

The buffered netlists are written by OpenROAD after the fan-out repair, which links the design
flat. They hold no submodules, and they contain the buffer trees that the timing of the top was
run on.

Every RTL file of rtl/qn_top.f stays unless a netlist defines its module, and so does every
checker of dv/sva unless it is bound to such a module. The checkers of the RTL parts of a partial
run therefore still run. A netlist has none of the signals that the checkers of its own unit read.

X start
~~~~~~~

The flops of the ASAP7 cell models are UDP tables, so every flop starts at X, and so does every
register of an RTL part. A testbench holds reset with every input idle, releases it and checks the
outputs at every falling clock edge. It then gives the netlist some real work, which shows that the
clock reaches the flops and the pass is not the work of the asynchronous reset alone. The same
simulation is then run without reset and must fail, so we know the X of the flops reaches the
checked outputs.

Icarus gives every module instance a scope of its own, and with the cell models as modules it needs
about 10 KB a cell to compile a netlist (table below). The 837,874 cells of the N = 4 top would
take it past 8 GB. dv/gls/inline_cells.py therefore writes every cell as the gates and UDP
instances of its model, placed in the module that holds the cell. These are the primitives and
tables of the platform models, which still supply the UDP definitions. Only the timing part of each
model is left out (the specify block and the gates that feed its timing checks), which Icarus skips
anyway without ``-gspecify``. The notifier register of the flops is never assigned and stays X, so
one register serves every flop of a module. ``CELLS=platform`` runs the check on the platform models
as they are. On the qn_upd netlist both runs give the same output log, with and without reset.

.. list-table::
   :header-rows: 1

   * - Netlist (cells in the elaborated design)
     - Icarus compile, platform models
     - Icarus compile, inlined
     - Simulation, platform and inlined
   * - qn_upd (38,851)
     - 437 MB
     - 244 MB
     - 155 MB, 75 MB
   * - qn_cmd (68,482)
     - 691 MB
     - 407 MB
     - 251 MB, 118 MB

The qn_cmd figures come from a testbench that only ties its inputs and runs the clock. That is
about 5.7 KB a cell inlined (after the 21 MB that Icarus needs for the models alone). The whole
N = 4 top of the stitched flow has 1,154,402 cells and took 6.1 GB to compile and 1.8 GB to
simulate (see Whole top below).

Top-level tests
~~~~~~~~~~~~~~~

Verilator cannot read UDP tables, so dv/gls/cell_functions.tcl has Yosys write every cell as a
module built from the function in its liberty file. Each unit netlist and every submodule kept in
it is verilated as a hierarchical block of its own (``hier_block`` in a generated .vlt file and
``--hierarchical``), so no step holds the whole top flat and a module used several times (the eight
lanes of qn_vec, the PEs) is verilated once. ``HIER=parts`` makes blocks of the units only, which
is all there is to make on the flat netlists of the stitched flow. qn_spad
is not a block, because the skip latency tests read its write ports by name and Verilator keeps the
signals of a block out of the parent model.

The harness releases the two reset synchronizers of qn_rst_ctrl at time 0 by setting their
registers, which a netlist of qn_top does not have. Its build defines QN_NETLIST_TOP, and the
harness then leaves them to start random. The power-on pulse of rst_n or the first hard reset
clears them, because the flops of the netlist also reset at a clock edge while their reset is low.
The default tests are regs and conv_layer for the top and step_fc for a unit, and ``TEST=`` picks
others.

SRAM macros
~~~~~~~~~~~

The target finds the macros by name in the netlists (every instance of a ``fake`` cell). Yosys
keeps each as a black box read from its liberty file, and both simulators take its model from
dv/gls, which has a file per macro under the macro name. We do not use the platform models. Those
of the register files have the ports of a single-port RAM instead of the pins of their liberty
files, and the one of fakeram7_256x256 ORs the write data into the stored word. The two register
files share one body (fakeregfile.v, with the address width as a parameter) behind wrappers that
carry the macro names and pins.

Our models have one cycle of read latency, and the read data is X until the first read. After
that it holds through writes and idle cycles, as in the flop models of qn_ram_sp and qn_ram_rf. A
write with an unknown enable or address turns the whole array to X. A fakeregfile read of the word
written at the same edge gives X, because qn_ram_rf leaves that case undefined. In Verilator every
X becomes a random value (``--x-assign unique``).

.. list-table::
   :header-rows: 1

   * - Model
     - Pins
     - Instantiated by
   * - fakeram7_256x256
     - clk, ce_in, we_in, addr_in[7:0], wd_in[255:0], rd_out[255:0]
     - qn_ram_sp with AW = 8 and DW = 256 (the scratchpad banks)
   * - fakeram7_256x32
     - clk, ce_in, we_in, addr_in[7:0], wd_in[31:0], rd_out[31:0]
     - no wrapper yet
   * - fakeregfile_64x64, fakeregfile_128x64
     - rclk, wclk, ren_in, raddr_in, rdata_out[63:0], wen_in, waddr_in, wdata_in[63:0],
       wmask_in[63:0]
     - qn_ram_rf

Update unit
~~~~~~~~~~~

dv/gls/qn_upd_xstart_tb.v holds rst_n and unit_rst_n low for five cycles with every input idle
(valids low, register inputs at their reset values), releases both and samples the outputs below
at every falling clock edge for 64 cycles. It then sends one STEP_BEGIN and keeps checking for
another 16 cycles. The command must come back done with its tag and leave upd_regs_in_step set.

.. list-table::
   :header-rows: 1

   * - Outputs
     - Rule
   * - upd_cmd_ready, upd_cmd_done, upd_idle, upd_spad_rd_req, upd_wb_valid, upd_dma_rec_valid,
       upd_regs_err_valid, upd_regs_exp_taken, upd_regs_step_skipped, upd_regs_step_done
     - 0 or 1 in every cycle
   * - upd_wb_ls_exp, upd_vec_ls_exp, upd_regs_exp, upd_regs_clean, upd_regs_step,
       upd_regs_pending, upd_regs_in_step, upd_regs_step_faulted, upd_regs_committing,
       upd_regs_h_step, upd_regs_h_norm, upd_regs_h_nonfinite, upd_regs_h_flags
     - 0 or 1 in every bit and every cycle, because other units and software read them at any time
   * - upd_cmd_tag, upd_regs_err_index, upd_regs_err_cause, upd_spad_rd_addr, upd_wb_addr,
       upd_wb_data, upd_wb_fmt, upd_dma_rec_addr, upd_dma_rec_data
     - known while their qualifier (done, err_valid, rd_req, wb_valid, rec_valid) is high

For the second check the N = 4 top is built from rtl/qn_top.f with the netlist in place of
rtl/upd. qn_upd_chk, qn_upd_formal_chk and qn_upd_commit_chk are left out because they bind to
qn_upd, and every other bound checker stays. The update unit has no array parameter, so the N = 16
netlist is the same logic as at N = 4. The default test is step_fc, a fully connected training
step whose COMMIT runs the table check, pass 1, the norm and pass 2 over both weight matrices.

We ran both on the synthesized netlist of the update unit with shared FP32 units and four-word
buffers (1,361 flops with asynchronous reset and 4,395 without). Yosys turned it into 90,655
generic gates.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - X start, 80 cycles after reset release
     - pass, every listed output known in every cycle
   * - X start without reset
     - fails as it must (1,680 unknown output samples, and the STEP_BEGIN is never done)
   * - step_fc with the netlist (``make gls``)
     - pass, 13,862 cycles, 1,536 of 1,536 weight masters and 20,000 bytes matching the model,
       8 NumPy checks passing

The earlier netlist, before the FP32 units were shared (1,365 and 7,942 flops, 173,588 generic
gates), passed the same three checks and the two below. The N = 4 top took about nine minutes to
build on two cores of the shared machine. These two were not repeated on the current netlist.

.. list-table::
   :header-rows: 1

   * - Check on the earlier netlist
     - Result
   * - 18 more tests on the same build, run with ``make -C dv/tb tests`` and the file lists of
       make gls: step_conv, hard_reset, soft_reset, corner_reset_commit, corner_commit_table,
       corner_loss_scale_limits, review_commit_late_fault, review_soft_reset_queue,
       review_loss_scale, review_stale_nan_gradient, review_step_order, review_skip_latency,
       review_first_fault, skip_latency, skip_latency_wgrad, stream_faults_a, stream_faults_b, regs
     - 18 of 18 pass
   * - step_fc with one XNOR2 of the pass 2 update adder (exponent of in_a, cell _2030_) changed
       to XOR2 in a copy of the netlist
     - fails as it must, 7,164 of 20,000 bytes differ from the model (the X start still passes)

upd_regs_exp_taken and upd_regs_step_done become known at the first clock even without reset,
because they are cleared in every cycle that does not set them.

With the flow of this release (prepared netlist, cells inlined for Icarus, qn_upd and its five
kept submodules as hierarchical blocks) we ran ``make gls UNIT=qn_upd ARRAY_DIM=4`` on the N = 4
netlist of the current RTL (33,636 cells in the netlist text, 38,851 once the shared FP32 units are
counted per instance). The X start passes, fails without reset with 1,680 unknown output samples,
and step_fc passes in 15 s. That run made the qn_upd block only (``HIER=parts``), and the top build
took 886 s with an 818 MB peak. With every kept submodule as a block as well (the default) the
build took 1,121 s with a 699 MB peak, and step_fc passed again.

Whole top
~~~~~~~~~

dv/gls/qn_top_xstart_tb.v keeps APB idle and the AXI subordinate silent (every ready and valid
input low, so no transfer completes). It holds rst_n low for five cycles and then checks that
apb_pready, axi_rready, axi_bready and every valid output are low, as the Reset section of the
interface specification requires. After the release it checks the outputs below at every falling
clock edge for 100 cycles, and then in every cycle of six APB transfers. PRDATA and PSLVERR are
sampled a quarter cycle into the access phase.

.. list-table::
   :header-rows: 1

   * - Outputs
     - Rule
   * - apb_pready, apb_pslverr, axi_arvalid, axi_rready, axi_awvalid, axi_wvalid, axi_bready, irq
     - 0 or 1 in every cycle
   * - axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst
     - known while axi_arvalid is high
   * - axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst
     - known while axi_awvalid is high
   * - axi_wstrb, axi_wlast
     - known while axi_wvalid is high
   * - apb_prdata
     - known in the access phase

The expected values of the transfers come from the Registers section of the interface
specification.

.. list-table::
   :header-rows: 1

   * - Transfer
     - Expected
   * - read ID (0x000)
     - 0x514E0100, apb_pslverr low
   * - read STATUS (0x008)
     - 0
   * - read RING_LOG2 (0x018)
     - 4
   * - read 0x002 (not a multiple of 4)
     - 0 with apb_pslverr high
   * - write 9 to RING_LOG2, then read it
     - 9

The earlier flow flattened the whole top. On the 837,874-cell N = 4 netlist of that flow (147,369
flops, 32 fakeram7_256x256, 16 qn_pe kept whole) Icarus was killed at about 12 GB while it
elaborated the netlist with the cell models as modules, and the Yosys flatten for Verilator passed
15 GB and was stopped. The macro models had passed regs, step_fc, skip_latency, conv_layer,
step_conv and hard_reset with the N = 16 qn_spad netlist in the N = 4 top.

With the parts flow we ran the N = 4 top on three partial sets, each part synthesized on its own
with ``make synth UNIT=<unit> ARRAY_DIM=4`` (qn_regs with ``UNIT_PARAMS="MAC_W 5"``). Every run
was on the shared machine with JOBS=2, and the peaks are those of the largest single process (GNU
time). The netlist of qn_top itself did not exist yet, and we did not synthesize qn_dist.

.. list-table::
   :header-rows: 1

   * - Step
     - Set A: qn_regs, qn_cmd, qn_dma, qn_upd (191,000 cells)
     - Set B: set A with qn_spad, qn_vec, qn_array (567,000 cells)
     - Set C: set B with qn_wb (790,000 cells)
   * - prepare_netlist.tcl, largest part
     - 44 s, 680 MB (qn_dma)
     - 76 s, 679 MB (qn_dma)
     - 140 s, 1,860 MB (qn_wb)
   * - Icarus compile, inlined cells and RTL of the other parts
     - 60 s, 1,165 MB
     - 202 s, 2,818 MB
     - 557 s, 3,973 MB
   * - X start
     - pass, 38 s, 353 MB
     - pass, 133 s, 1,027 MB
     - pass, 62 s, 1,361 MB
   * - X start without reset
     - fails as it must (592 unknown output samples)
     - fails as it must (592)
     - fails as it must (592)
   * - Verilator build of the harness
     - 2,277 s, 1,815 MB (``HIER=parts``, four blocks)
     - stopped after 25 minutes with 24 of 28 blocks verilated (``HIER=modules``), because it
       held 3.3 GB in the parent and 1.8 to 2.1 GB in each of two block processes beside other
       jobs on the machine
     - not run
   * - regs
     - pass, 7 s
     - not run
     - not run
   * - conv_layer
     - pass, 664,422 cycles as on the RTL, 295,296 bytes compared with no mismatch, 469 s
     - not run
     - not run

Each hierarchical block is verilated by a Verilator process of its own, but each of them appears to
read every netlist of the tree, most likely because qn_top refers to every unit. In set B the block
process of qn_regs (3,656 cells) reached 1.76 GB, about as much as the largest block (2.1 GB), and
the parent held 3.3 GB. Two blocks are verilated at a time with JOBS=2. Set B ran with a version of
the target that found the netlists through ``-y`` instead of the file list, which did not change
this.

Almost all of the 214,825 cells of qn_wb sit in the qn_wb module itself, so its block will be the
largest one, about 200,000 cells on top of what every block process needs to read the tree. At the
19 to 22 KB a cell that Verilator took on qn_cmd (1.3 to 1.5 GB for 68,482 cells on its own) that
block alone may need 5 to 6 GB.

The handling of a qn_top netlist (unit stubs dropped, ARRAY_DIM declared again, QN_NETLIST_TOP in
the harness) was tried on a stand-in that we synthesized with Yosys alone, qn_top with the units
as black boxes mapped to the ASAP7 cells without the layout flow. With every unit as RTL its X
start passes (450 MB to compile) and fails without reset as it must, and in the harness (363 s
to build, 1,061 MB) regs passes and conv_layer passes in 664,422 cycles with 295,296 bytes
compared and no mismatch.

We then ran the X start of the N = 4 top with every part a netlist of the stitched flow, using
``make gls UNIT=qn_top ARRAY_DIM=4 GLS_TARGET=xstart``. The set was synthesized from an earlier
state of the RTL than this release, so the run checks the flow and says nothing about the current
RTL. After the fan-out repair the ten parts hold 1,154,402 cells (154,572 of them flops) and 50
macros. The largest are qn_vec (265,337 cells), qn_wb (250,650) and qn_dist (221,373), and the
part qn_top holds 42,923. The netlists were prepared by a first call with ``GLS_TARGET=prepare``
(334 s), and the call above then took 803 s. An earlier run of the same steps gave the same
simulation logs.

.. list-table::
   :header-rows: 1

   * - Step
     - Time
     - Peak memory
     - Result
   * - prepare_netlist.tcl, ten parts one after another
     - 334 s (66 s for qn_wb and for qn_vec)
     - 2,348 MB (qn_vec)
     - passes
   * - inline_cells.py, ten parts
     - 21 s
     - 238 MB (qn_vec)
     - passes
   * - Icarus compile
     - 640 s
     - 6,115 MB
     - passes, no port differs in width
   * - X start
     - 79 s
     - 1,846 MB
     - passes, every listed output known in every cycle and every transfer as expected
   * - X start without reset
     - 74 s
     - 1,846 MB
     - fails as it must (710 unknown output samples, 2 wrong reads)

Without reset axi_arvalid, axi_rready, axi_awvalid, axi_wvalid, axi_bready and irq stay unknown in
all 118 checked cycles, and the reads of STATUS and RING_LOG2 return X in their low bits. The
compile needed about 5.3 KB a cell, a little less than qn_cmd on its own.

The same call was then run on the netlists of ``make synth UNIT=qn_top ARRAY_DIM=4`` from the RTL of
this release. The Icarus compile took 512 s and 6,009 MB while CI shared the machine, the X start
passed in 42 s, and the run without reset failed as it must with the same 710 unknown output
samples (41 s).

The Verilator build of the harness on the whole top was not run, so regs and conv_layer have not
run on it at gate level. It is expected to need about 10 GB and an hour, and the shared machine
had no such window beside the layout runs. For a finished synthesis at N = 4 the single command for both
checks is ``make gls UNIT=qn_top ARRAY_DIM=4``.

The routed netlist (6_final.v) has not been tried. Its filler and tap cells need models, and with
zero-delay cells the data launched by one branch of its clock tree can race the clock of another.

Fixes from the review of the feature-complete block
---------------------------------------------------

The review of the feature-complete block asked for the changes below. Each row names the tests
that check it. Where a test was run on the RTL before the change, the row says how it failed there.

.. list-table::
   :header-rows: 1

   * - Finding
     - Change
     - Tests
   * - CONV_BWD with K > 4 at 5 to 14% of the array rate
     - Kernel transposer with two RAM banks, the next block's kernel loaded while the current one
       runs
     - perf_conv_bwd_large_k (``long``, K = 5 and 7 at 99% of CONV_FWD), conv_bwd_large_k, the
       distributor testbench rates
   * - A ragged last CONV_WGRAD pass swept the map twice
     - One block per pass, the column count of a transposed group applies to its last phase
       (qn_wb_seq, qn_dist_wgrad_walk)
     - unit-dist-16 and unit-dist-4 hold every rate shape to one sweep (128 checks fail on the old
       RTL), unit-wb-16 and unit-wb-4 (write mismatches on the old qn_wb_seq), conv_wgrad_ragged,
       conv_wgrad_ragged_random, perf_conv_wgrad, mutants m32 and m34
   * - FC_BWD with FP32 output and short FC_FWD blocks
     - Measured at 0.43% and 1.27% of a two-layer step, under the 10% that asked for a fix
     - perf_fc_step
   * - qn_wb_b hung on two mode B completions in one cycle
     - Every completion source sets the full flag of the tile it names, so two can land in one
       cycle
     - unit-wb-16 and unit-wb-4 without the distributor's gap (hung on the old RTL),
       qn_wb_b_chk
   * - An ``initial`` under ``ifdef VERILATOR`` in qn_rst_sync
     - Removed. The harness deposits the synchronizers at time 0
     - regs, conv_layer, soft_reset, hard_reset and corner_reset_commit from random initial state,
       seeds 1 to 8 at N = 4 (40 runs)
   * - No proved bound on a whole COMMIT
     - COMMIT length proof cut at NORM and PASS_TWO for tables of one or two entries
     - ``make formal`` (qn_upd_bound tasks, with the pass_two_short witness), a_commit_proved in
       every top-level test
   * - Literal port widths in rtl/cmd, rtl/vec, rtl/upd and the weight-gradient sequencer
     - Port-name headers with the widths declared after the include
     - ``make lint``, ``make elab``
   * - Three ways of steering scratchpad read returns in qn_dist
     - One grant record in qn_dist_read for all three sequencers, the FC preload on
       qn_dist_preload
     - unit-dist-16 and unit-dist-4 with identical cycle counts, a_port_owner, a_one_reader and
       a_record_one_owner of qn_dist_chk
   * - Files past about 600 lines of logic
     - qn_upd split into qn_upd_record and qn_upd_fpu
     - The update unit proofs and tests. rtl/top/qn_top.v stays above the limit with net
       declarations and unit instances alone (README, Known issues)
   * - CI step times
     - Measured on a clean clone alone on 8 cores
     - Continuous integration, Step times

Command path and reset timing
-----------------------------

The faults below were found in the command path and the flow of the feature-complete block. Each
test failed on the RTL or flow before its change and passes after it, except the checkers and unit
cases that need a port added by the change and so cannot be built without it. The tests of the
first four rows are black-box tests written from the interface specification.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change
     - Tests
   * - CTRL.ABORT written while a COMMIT was undecided waited for the COMMIT to end, so the step
       committed and the abort set the pending-fault flag
     - The abort waits out a STEP_BEGIN in the scoreboard but passes a COMMIT (qn_cmd_dispatch)
     - ctrl_abort_commit (the step committed, e stayed 16), unit-cmd with a_abort_passes_commit,
       mutant m36
   * - CTRL.ENABLE written during a soft reset's drain was taken, and fetching started from tail 0
       before the kept tail was written back, so the ring ran round and commands ran twice
     - ENABLE and SOFT_RESET writes are ignored while STATUS.SOFT_RESET is 1 (qn_regs), and the
       fetcher waits for the kept tail (qn_cmd_fetch)
     - ctrl_soft_reset_enable, ctrl_soft_reset_repeat (a_in_order fired), unit-regs, unit-cmd
       (restore_held, restore_write), mutants m39, m40 and m43
   * - A ring fetch planned or taken before ENABLE fell, or before the soft reset stopped
       fetching, went to AXI afterwards at the old RING_BASE
     - Planned and untaken requests are withdrawn when fetching goes off, and a request taken by
       qn_dma_rd but not yet on ARVALID is dropped and reported withdrawn
     - ring_fetch_enable (AR at 0x190100 after ENABLE was set again), ring_fetch_soft_reset (AR
       281 cycles into the soft reset), unit-cmd (enable, soft_reset, enable_wait,
       soft_reset_wait), unit-dma (fetch_stop, fetch_stop_blocked), qn_top_chk, mutants m37, m41
       and m44
   * - STATUS.BUSY followed a doorbell two cycles late and an ENABLE or HALT_CLEAR write one cycle
       late
     - qn_regs ORs a ring term from the pointers as written into the command unit's busy flag and
       uses it for STATUS.BUSY, PERF_CYC and IDLE
     - busy_after_doorbell (8 mismatches), unit-regs status_busy (27 errors), mutant m42
   * - A request planned before a ring fetch error was still fetched after the halt, and
       CTRL = ENABLE | SOFT_RESET left ENABLE set for a cycle
     - fetch_run includes the halt, and a CTRL write that requests a soft reset writes ENABLE 0
     - unit-cmd (halt_first, halt_last), unit-regs (soft_reset_enable), mutants m45 and m46
   * - rst_n was cut in every unit run, so the release of the unit and core resets was never
       timed
     - The false path stays on the asynchronous rst_n of qn_top and qn_rst_ctrl, the stitched
       top ends paths at the reset pins, and synth-timing checks the reset fan-out
     - ``make pnr UNIT=qn_upd`` and ``make pnr UNIT=qn_regs`` (recovery and removal timed),
       ``make synth UNIT=qn_top ARRAY_DIM=4`` (Reset release)
   * - ``make pnr-corners`` compared no figure with zero and lost the exit status of its script
     - syn/pnr_corners.tcl fails on any miss and the recipe keeps its status
     - Sign-off of a layout
   * - STATUS.BUSY read 1 for up to three cycles after a CTRL write cleared ENABLE with no ring read
       on AXI, and PERF_CYC and IDLE were as late, because the busy flag of the command processor
       was a register that also covered the unfetched ring and bursts planned or waiting for AR
     - cmd_regs_busy covers only commands queued, in decode or in the scoreboard (qn_cmd),
       qn_dma_rd sends dma_regs_fetch_busy for a ring read from ARVALID to the hand-over of its
       last beat, and qn_regs ORs both with its ring term (microarchitecture document, section DMA)
     - busy_enable_pulse, unit-cmd (busy_plan_1 to busy_plan_6, busy_drop and busy_queue, all
       failing at bda7263), unit-regs and unit-dma (fetch_busy), a_busy_ring_read, a_fetch_busy,
       a_fetch_last_handed, a_busy_queued and a_busy_offered, the qn_dma_rd proof
   * - A RING_LOG2 write that shrank the ring left RING_TAIL above the new size, so it read back
       unreduced and the next ring fetch started outside the ring
     - qn_regs masks every source of the RING_TAIL read with the current size, and qn_cmd_fetch
       masks its tail, its fetch pointer and the soft reset tail load in every cycle and plans no
       burst for two cycles after a size change. The model reduces RING_TAIL at a RING_LOG2 write
       and keeps RING_HEAD as written.
     - ring_size_shrink, unit-regs (ring_shrink), unit-cmd (shrink and shrink_reset, both failing
       at bda7263), a_tail_in_ring, a_plan_in_ring, a_request_in_ring and a_in_order,
       ``make -C dv/model run``

Mutants and formal proofs
-------------------------

The mutation table, its rules and the proofs of its equivalent rows are in doc/mutants.rst, and the
formal proofs of the design in doc/formal.rst.
Five rows are proved equivalent instead of killed (m24 with eqy, m13 with a SymbiYosys miter of
the writeback from reset, m48 to m50 with miters of the ring fetcher under the rule that RING_LOG2
is written only while ENABLE is 0), and run.sh proves them again in every run.

The COMMIT length proof has 12 tasks, so ``make formal`` runs 22. Their times from one run with two
jobs on the shared machine are in doc/formal.rst, Results. The COMMIT length proof is also checked in every top-level test by
a_commit_proved of qn_upd_commit_chk, for COMMITs inside the environment of the proof.

Coverage
--------

``make -C dv/cov coverage TESTS="..."`` builds the N = 4 model a second time with Verilator's
``--coverage-line --coverage-user`` (``COVERAGE=1`` of dv/tb/Makefile, into obj_n4_cov), runs the
given top-level tests and the tests of dv/tb/tests_cov.cpp on it, merges the counts of every test
with verilator_coverage and reports line and branch coverage of rtl/ per file and in total. The
instrumented model keeps ``--assert`` and every bound checker, so a test that passes on it has
passed every check of the plain build. In CI the list is TOP_N4_TESTS of the top Makefile.

Line coverage counts every source line that Verilator places in a statement block, and branch
coverage counts every if, else and case arm, with the instances of one module merged. The checkers
of dv/sva and the testbench are left out. The flow fails when a tool, a counts file or a report
section is missing, when a line of the counts or of dv/cov/exclusions.txt cannot be parsed, when a
test fails, when a cover point of the table below is never hit, or when line or branch coverage of
rtl/ is under 90%. Each line of dv/cov/exclusions.txt names a file and a line range, repeats the
text of the first line (so an entry fails once its code moves) and gives the reason. An entry that
excludes nothing fails as well. The uncovered lines and branches go to uncovered.txt in the build
folder.

A miss that stands in the known issues of the README is also listed in dv/cov/known_misses.txt
(``lines``, ``branches`` or ``cover NAME``). Such a miss is reported and does not fail the run, but
any other miss does, and so does a listed miss that is met again, so the list stays current. The
90% target itself is unchanged.

The first run (the 24 entries of TOP_N4_TESTS in 27 processes plus the 7 tests of the flow, seed 1,
nothing excluded) gave 2,010 of 2,151 lines (93.4%), 515 of 640 branches (80.5%) and 30 of 32 cover
points. The latest run (``make coverage JOBS=6``, seed 1) adds the directed coverage tests below to
TOP_N4_TESTS and has the exclusions below, the corrected mode A to B point and three unreachable
defaults fewer in the RTL. Every test passed on the instrumented model.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
     - Target
   * - Lines of rtl/
     - 2,137 of 2,137 (100%), 19 excluded
     - 90%
   * - Branches of rtl/
     - 630 of 630 (100%)
     - 90%
   * - Cover points
     - 32 of 32 hit
     - every point

Exclusions
~~~~~~~~~~

We exclude a line only when no N = 4 run can reach it, and dv/cov/exclusions.txt gives the reason of
each entry. There are four kinds. The tree_level function of qn_array only runs at elaboration. The
defaults of a state machine whose register has unused encodings (qn_dist_conv, the serve engine of
qn_dist_ktrans, qn_upd, qn_upd_norm) are kept because they return an upset register to idle, but no
test can get there. The defaults of the generated sigmoid and seed tables are never taken because
every one of the 32 segments and 128 seed indices has a row. The two-word preload vector of qn_dist_pre needs a block of more than 8
columns and so only runs at N = 16. We checked that the N = 16 distributor unit test runs it with a
counter in a scratch copy of qn_dist_pre (828 two-word preloads over the whole test).

Where a case already lists every value of its state register, we removed the default from the RTL
instead of excluding it (the load engine of qn_dist_ktrans and the walk of qn_upd_pass).

Directed coverage tests
~~~~~~~~~~~~~~~~~~~~~~~

Most branches missed by the first run were entries of the reciprocal square root seed table.
commit_norm_seeds runs one step per seed index, each with a COMMIT of one or two table entries of
16 elements. The gradients are chosen so that the scaled sum of squares x lands in the middle of
the wanted bucket at a random exponent between −60 and 61, and the test recomputes x in the
reduction order of the specification and fails unless all 128 indices are reached. Eight more steps
have subnormal sums, among them one with every gradient at ±2^−54 and e = 16 (x = 2^−136), and one
step has a zero sum. CLIP is set for each step to +infinity, +0, or 0.25, 0.9, 1 or 3 times the
norm, so the clip factor falls on both sides of 1, and e is 0, 7, 16 or 24. Every step must commit.
The registers are compared with the model after each step, and the masters, BF16 copies and health
records at the end. Note that three Newton iterations hide a small seed error. With entry 77 of
the model's seed table changed by 1% the test still passed, and with 10% it failed at H_NORM, so
the test shows that every entry is used and close to its value, not that it is bit-exact.

cov_nonfinite_last_lane runs 23 steps, each with one command that writes a NaN or infinity into the
top lane of its output words, with the operands loaded before STEP_BEGIN. It covers OUTER, FC_BWD,
FC_FWD, CONV_FWD, CONV_BWD and CONV_WGRAD in BF16 and FP32 and with ACC, and eight vector
commands. Each step must skip with the non-finite cause alone, and the outputs and health registers
are compared with the model. corner_nan_last_lane misses c_nonfinite_last_lane_fence at N = 4
because the word with the highest address is not the last one written. Each block leaves the array
last row first, so the last word written is the one of the first row and first column tile of the
last block. We therefore put the value in the top lane of every output word where we can.

cov_mode_a_to_b issues FC_BWD right behind CONV_FWD, CONV_BWD, CONV_WGRAD, OUTER and FC_FWD in nine
shapes, with a small and a large FC_BWD. Each pair runs alone, behind a 512-word load and a
256-word ADD, and with a 512-word store, a 512-word load and a 1,024-word ADD placed between the
mode A command and FC_BWD, so that other units read and write the scratchpad banks while the array
drains. The memory latency is cut to 12 cycles so that the load data arrives in that window.
cov_outer_acc_tiles runs OUTER with 72 to 144 features, most of them with ACC, so that the preload
stream moves to a fifth column tile inside one neuron tile. Both compare every result with the
model.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles at N = 4, seed 1
     - Result
   * - commit_norm_seeds
     - 118,834
     - Pass, 128 of 128 seed indices reached
   * - cov_nonfinite_last_lane
     - 37,310
     - Pass, c_nonfinite_last_lane_fence hit 11 times
   * - cov_mode_a_to_b
     - 710,394
     - Pass
   * - cov_outer_acc_tiles
     - 9,414
     - Pass

c_mode_a_to_b_results_queued, with its condition on the writeback described above, was hit 119
times in the latest run.

Cover points
~~~~~~~~~~~~

The cover points are ``cover property`` statements in dv/sva/qn_cover_chk.sv, bound to the unit
named in the table. Verilator counts a cover point once for every clock edge at which its property
matches, and a point of a unit with several instances (every FIFO, every scratchpad bank) counts
when any instance hits it. The report lists every count, and the flow fails when a point is zero
or when this table and the checker file disagree on the names.

``c_mode_a_to_b_results_queued`` first asked for a result at the array output at the first mode B
slot. That never happens, because the distributor starts mode B only while it holds the chain
credit, and the array returns the credit only after the writeback has taken the last result of the
block. Mode A results can therefore only be waiting inside the writeback, so the point now tracks
mode A commands whose last descriptor the writeback has taken and whose done it has not yet
reported.

``c_nonfinite_last_lane_fence`` is not hit by the N = 4 list. A block leaves the array last row
first, so the word a command writes last is the one of the first row and the first column tile of
its last block, and no test of the list puts a NaN or infinity in its top lane yet. We checked on
the instrumented N = 4 model that an OUTER of one neuron and 8 features with x[7] infinite hits it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Unit
     - Condition
   * - ``c_cause_opcode``
     - qn_regs
     - An error with cause OPCODE
   * - ``c_cause_spad_extent``
     - qn_regs
     - An error with cause SPAD_EXTENT
   * - ``c_cause_mem_extent``
     - qn_regs
     - An error with cause MEM_EXTENT
   * - ``c_cause_kernel``
     - qn_regs
     - An error with cause KERNEL
   * - ``c_cause_align``
     - qn_regs
     - An error with cause ALIGN
   * - ``c_cause_master_write``
     - qn_regs
     - An error with cause MASTER_WRITE
   * - ``c_cause_field``
     - qn_regs
     - An error with cause FIELD
   * - ``c_cause_step_nested``
     - qn_regs
     - An error with cause STEP_NESTED
   * - ``c_cause_commit_nostep``
     - qn_regs
     - An error with cause COMMIT_NOSTEP
   * - ``c_cause_commit_table``
     - qn_regs
     - An error with cause COMMIT_TABLE
   * - ``c_cause_axi_slverr``
     - qn_regs
     - An error with cause AXI_SLVERR
   * - ``c_cause_axi_decerr``
     - qn_regs
     - An error with cause AXI_DECERR
   * - ``c_cause_fetch_slverr``
     - qn_regs
     - An error with cause FETCH_SLVERR
   * - ``c_cause_fetch_decerr``
     - qn_regs
     - An error with cause FETCH_DECERR
   * - ``c_cause_rec_write``
     - qn_regs
     - An error with cause REC_WRITE
   * - ``c_cause_abort``
     - qn_regs
     - An error with cause ABORT
   * - ``c_step_skipped``
     - qn_regs
     - A step ends skipped
   * - ``c_step_done``
     - qn_regs
     - A step ends with its update applied
   * - ``c_soft_reset_dma_busy``
     - qn_top
     - CTRL.SOFT_RESET while the DMA has transfers open
   * - ``c_soft_reset_array_busy``
     - qn_top
     - CTRL.SOFT_RESET while the distributor is busy
   * - ``c_read_error_mid_burst``
     - qn_top
     - An R beat with SLVERR or DECERR that is not the last of its burst
   * - ``c_cmd_queue_full``
     - qn_cmd_queue
     - All 32 command queue entries in use
   * - ``c_reads_all_slots``
     - qn_dma_rd
     - All 32 read slots outstanding
   * - ``c_writes_all_outstanding``
     - qn_dma_wr
     - 16 write bursts outstanding
   * - ``c_write_slverr_mid_store``
     - qn_dma_wr
     - A B response with SLVERR while later bursts of the store are still open
   * - ``c_mode_a_to_b_results_queued``
     - qn_top
     - The first mode B slot while the writeback has not yet written all words of a mode A command
       whose last descriptor it has taken
   * - ``c_mode_b_to_a_results_queued``
     - qn_array
     - The first mode A slot while a mode B result waits at the writeback
   * - ``c_nonfinite_last_lane_fence``
     - qn_wb_wport
     - A NaN or infinity in the top lane of the last word of a command
   * - ``c_bank_conflict``
     - qn_spad_bank
     - Two ports request one bank in the same cycle
   * - ``c_bank_read_write_conflict``
     - qn_spad_bank
     - A read port and a write port request one bank in the same cycle
   * - ``c_bank_three_way``
     - qn_spad_bank
     - Three or more ports request one bank in the same cycle
   * - ``c_fifo_full``
     - qn_fifo
     - A FIFO holds its full depth

Continuous integration
----------------------

CI runs ``.ci/run`` on a clean clone with an empty HOME. It installs the packages the checks
import and then runs ``make ci JOBS=$(nproc)``, which runs the steps below in order and prints
a line ``ci: <step> took <seconds> s`` after each one. The run must finish within 120 minutes
on 8 cores. We aim at about ten minutes for lint, elab and test together and about thirty for
everything.

.. list-table::
   :header-rows: 1

   * - Step
     - What it runs
   * - tools
     - Every tool and Python package of the later steps must be present. A missing one fails.
   * - lint
     - Verilator -Wall and slang on N = 16 and N = 4, then Verilator on the bound checkers and on
       the macro branches of qn_ram_rf, qn_ram_sp and qn_fifo_rf (QN_ASAP7_MACROS defined, with
       the macro models of dv/gls).
   * - elab
     - Yosys (read_slang) elaborates qn_top and checks for latches, loops, undriven and multiply
       driven nets (syn/elab.ys). Beside it, the Yosys Verilog front end of the synthesis flow
       reads the RTL, and ``check`` must report no problem at N = 16 and N = 4.
   * - test
     - The model self-check, the unit testbenches and the top-level tests at N = 16 and N = 4.
   * - mutants
     - Every row of the mutation table (doc/mutants.rst), each killed by its test or proved
       again, a waived row only reported.

Most of the time goes into Verilator builds and the longest top-level tests, so the steps are
arranged to run those side by side:

* ``make lint`` runs its six checks (Verilator and slang at N = 16 and at N = 4, Verilator on the
  bound checkers and on the macro branches of the storage wrappers) as parallel make jobs.
* ``make test`` runs its four parts (model, unit testbenches, top level at N = 16 and top level at
  N = 4) at the same time. The N = 16 model is the longest build and starts first, and the unit
  builds and the N = 4 model fill the cores beside it.
* ``make test-unit`` runs the twelve unit testbench builds and runs (array, spad, wb and wbt at
  N = 16 and N = 4, dist at N = 16 and N = 4, vec, dma, cmd, regs) as parallel make jobs. They share no
  files.
* ``make test-top-16`` and ``make test-top-4`` (together ``make test-top``) build their model once,
  and dv/tb/run_tests.sh runs the tests of one binary as parallel processes, JOBS at a time, in the
  order of the list, which puts the longest first. Every test has a wall-clock limit
  (``TEST_LIMIT``, 1800 s), and a test that fails, crashes, runs out of time or exits without its
  PASS line counts as a failure. The runner prints one line per test with its wall-clock and user
  time and then ``N passed, N failed``, and it fails if any test failed. The log of each test is
  kept in build/tb/logs_n16/ and build/tb/logs_n4/.
* A long test with a case list runs as shards. ``conv_random/4`` in a list runs conv_random as four
  processes with ``+shard=1/4`` to ``+shard=4/4``, and shard K takes the cases whose index is K-1
  modulo 4. Each shard draws the whole case list and the same input data before it picks its
  cases, so every case keeps its shape and addresses, and every shard must print its own PASS
  line. A shard without a case, or a test that ignores ``+shard``, fails. conv_random,
  conv_random_bwd_wide and conv_bwd_large_k are split in three at N = 16 and in two at N = 4.
* The model build compiles the evaluation code that Verilator generates, the harness and the
  reference model at -O1 (``OPT_FAST``), the construction and reset code at -O0 (``OPT_SLOW``) and
  the Verilator runtime library at -O2. Before, -O2 was passed in the compiler flags and so applied
  to every file.
* ``make mutants`` reuses the builds of ``make test`` for its baseline and gives every row the
  shortest test that kills it, so only the rows of qn_upd, m20 of qn_regs and m36 of qn_cmd need a
  top-level build.

Elaboration crash
~~~~~~~~~~~~~~~~~

The elab step used to stop at random with a segmentation fault in Yosys, in OPT_CLEAN right after
PROC on the flattened qn_top (five crashes in six runs of ``make elab`` in one tree, and one in
three in ours). The opt_clean of Yosys 0.69 removes unused signals on several threads (its
``rmunused_module_signals`` runs on a ``ParallelDispatchThreadPool``). Nothing else in the run
varies, and the crash comes and goes from run to run on the same input, which points at a race
between those threads. We run the step with ``YOSYS_MAX_THREADS=1``. It reads and checks exactly
what it did before and writes a log with the same hash. The user time stays at about 80 s, and an
unloaded multithreaded run took 70 s of wall clock, so the single thread costs little.

.. list-table::
   :header-rows: 1

   * - Runs of ``make elab``
     - Threads
     - Result
     - Yosys user time
   * - 3, at commit 339980d
     - default
     - 1 segmentation fault, 2 passed
     - 78 to 86 s
   * - 3, at commit 339980d, each with core dumps enabled
     - default
     - 3 passed
     - 78 to 86 s
   * - 10 in a row, at commit fd95695
     - 1
     - 10 passed, log hash dc2573632d every time
     - 79 to 84 s
   * - 3 more, after merging main (commit c8fd8b9)
     - 1
     - 3 passed, log hash a2cd44811e every time
     - 84 s

The runs with the default thread count that passed were made while the machine was loaded far
past its core count. That changes the thread timing, so they do not show that the crash is rare.

Step times
~~~~~~~~~~

``bash .ci/run`` on a clean clone of the merged design (8 cores, JOBS=8) gave the times below. A
200-step training run and a niced synthesis shared the machine, so the figures are somewhat
pessimistic. The run failed in its mutant step on the m24 proof (its eqy script did not read the
shared operand unpacking module), and the distributor testbench ran every remaining case to its
watchdog under mutant m11, which took most of the step. Both are fixed. m11 and m24 were then run
again alone (``dv/mutants/run.sh m11 m24``), see below, and the rest of the table kept its result.

.. list-table::
   :header-rows: 1

   * - Step
     - Target
     - Wall clock
   * - tools
     - ``make tools``
     - 0 s
   * - lint
     - ``make lint``
     - 90 s
   * - elab
     - ``make elab``
     - 104 s
   * - test (model, 10 unit testbenches, 44 top-level tests at N = 16 and 20 at N = 4)
     - ``make test``
     - 838 s
   * - mutants (27 rows killed or reported, m11 to its time limit, m24 unproved)
     - ``make mutants``
     - about 31 min
   * - whole run
     - ``bash .ci/run``
     - 48 min 38 s

The rerun of m11 and m24 took 2 min 17 s: m11 killed at its first failing case, m24 proved
equivalent by eqy in 108 s.

The figures below come from one full ``bash .ci/run`` on a clean clone with CI=true
and an empty HOME, on 8 cores with nothing else running. Every step passed.

.. list-table::
   :header-rows: 1

   * - Step
     - Target
     - Wall clock
   * - lint (with the storage wrappers on their macro models)
     - ``make lint``
     - 27 s
   * - elab (slang and the Yosys Verilog front end)
     - ``make elab``
     - 50 s
   * - test (model, 12 unit testbenches, 78 processes at N = 16 and 38 at N = 4)
     - ``make test``
     - 261 s
   * - coverage (N = 4 on the instrumented model)
     - ``make coverage``
     - 175 s
   * - formal (22 tasks)
     - ``make formal``
     - 117 s
   * - mutants (58 rows: 49 killed, 8 proved equivalent with their failing variants, 1 waived)
     - ``make mutants``
     - 1,147 s
   * - whole run
     - ``bash .ci/run``
     - 29 min 42 s

lint, elab and test took 5 min 38 s together, within the ten-minute aim, and the whole run is
within the thirty-minute aim. The mutants step is the longest because the eqy proof of m24 takes
about 18 minutes on two jobs.

Time of lint, elab and test
~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the earlier run of 48 min 38 s, lint, elab and test took 17 minutes together against the
ten-minute aim. Within
the test step the top level ran one model after the other: the N = 16 model build (6.5 minutes of
wall clock), its tests (the longest being conv_random_bwd_wide with 133 s, conv_random with 132 s
and conv_bwd_large_k with 112 s), then the N = 4 build and its tests. We changed four things, all
described in the list above. The five lint runs go side by side, the two models are built and
tested at the same time as the unit testbenches, the generated C++ compiles at -O1 and -O0
instead of -O2, and the three longest tests run as shards. No check was removed and no test case
was dropped or shortened. ``--assert``, the bound checkers, -Wall, ``--x-initial unique`` and the
random reset are as before.

The machine was shared by seven other builds, a layout run and a long simulation while we
measured (load average 20 to 26 on 8 cores), and we were held to two jobs, so no whole
``make test`` could be timed on 8 cores. We measured every part on its own with
``/usr/bin/time -v`` and compare user (CPU) time. The load stretched the wall clock of the same
runs three to seven times and also inflates the user time somewhat, so before and after were
measured under the same load. A model build is timed in two parts, the Verilator run
(``make -C dv/tb BUILD=... ARRAY_DIM=N JOBS=2 <build>/obj_nN/Vqn_top.mk``) and the C++ compile
(``make -C dv/tb build ...`` afterwards).

.. list-table::
   :header-rows: 1

   * - Part
     - Target
     - Before (user time)
     - After (user time)
   * - lint, five runs
     - ``make lint``
     - 67 s (the same five runs in sequence), 90 s of wall clock in CI
     - 67 s, the longest run (Verilator on the bound checkers) 30 s
   * - N = 4 model, Verilator
     - ``make -C dv/tb .../obj_n4/Vqn_top.mk ARRAY_DIM=4``
     - 14 s
     - 18 s, same generated code apart from the compiler flags
   * - N = 4 model, C++
     - ``make -C dv/tb build ARRAY_DIM=4 JOBS=2``
     - 928 s
     - 229 s
   * - N = 16 model, Verilator
     - ``make -C dv/tb .../obj_n16/Vqn_top.mk ARRAY_DIM=16``
     - not measured, unchanged
     - 45 s
   * - N = 16 model, C++
     - ``make -C dv/tb build ARRAY_DIM=16 JOBS=2``
     - not measured
     - 354 s
   * - conv_layer at N = 4
     - ``make -C dv/tb run TEST=conv_layer ARRAY_DIM=4``
     - 41.9 s, 667,346 cycles
     - 45.3 s, 667,346 cycles and the same log
   * - top-level tests at N = 4 (22 tests, with conv_random and conv_random_bwd_wide)
     - ``make test-top-4 JOBS=2``
     - not run, the list is new
     - 231 s for 38 processes, 38 passed. The random tests ran in eight shards and
       conv_bwd_large_k in three. With two shards each, as the list now has them, these three
       tests were run again alone and passed.
   * - top-level tests at N = 16
     - ``make test-top-16 JOBS=2``
     - not measured
     - 614 s for 50 processes (the three longest tests in three shards each), 50 passed. The
       longest process was step_conv with 41 s.

Most of the compile time was the evaluation code at -O2. One large file of it took 52 s at -O2
and 19 s at -O1, and a file of construction code took 26 s at -O2 and 5 s at -O0. The cost is
about 8% more simulation time (conv_layer above).

Every unsharded test gave the same cycle count as in the CI run of the merged design (19 tests at
N = 4 and 41 at N = 16). For conv_random and conv_random_bwd_wide at N = 16 we compared the bytes
checked in every case, and the three shards together gave the same figures, case for case, as the
unsharded test.

At N = 4 the random convolutions are cheap, because the case list keeps every case under about
10,000 cycles there. conv_random took 32 s and conv_random_bwd_wide 36 s of user time in two
shards each. At N = 16 a cycle costs far more, so the three sharded tests are split in three.

Built and run one at a time (``make test-unit JOBS=1``, each build on two jobs) the ten unit
testbenches took 906 s of user time, and ``make test-model`` took 27 s. The array, dist, dma and
cmd testbenches now build at the same levels as the top-level model, which took their sum to about
750 s of CPU with identical output. spad, wb, regs and vec keep Verilator's default levels because
-O1 saved them nothing.

Adding up the user times, the test step now needs about 2,400 s of CPU: 910 s for the unit
testbenches, 400 s for the N = 16 model, 250 s for the N = 4 model, 610 s for the N = 16 tests,
230 s for the N = 4 tests and 30 s for the model self-check. That is about five minutes on 8 free
cores. The longest chain of the step (the Verilator run and the C++ of the N = 16 model, then its
longest test) takes about two and a half minutes, so the step is limited by the cores and not by
that chain. We therefore expect about five and a half minutes for ``make test`` and about eight for
lint, elab and test together. This was an estimate from parts measured under load. The timed CI run
in the table above measured 344 s for ``make test``.
