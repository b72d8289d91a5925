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
model on random array commands, and the top-level tests conv_fwd_fp32 and conv_random run it on the
RTL. The bound holds for any summation order, so it is the same at N = 16 and N = 4. A test whose
checker script cannot be read fails.

dv/numpy/qn_train.py trains the train200 network (two 3×3 convolutions and two fully connected
layers, see dv/tb/qn_train.h) in float64 from the same BF16 weights and data. The engine's loss at
every step must be within 10% of the NumPy loss at that step, and the NumPy loss must at least halve
over the 200 steps, so that the comparison shows learning. On the reference model alone
(``make -C dv/tb modelcheck``) the largest deviation is 2.7% at N = 16 and N = 4.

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
       check, barriers, discard up to COMMIT, fetch errors, abort, soft reset
   * - DMA
     - dv/unit/dma
     - Strided loads and stores with and without conversion, 4 KiB splits, 32 outstanding reads,
       16 outstanding writes, errors mid-burst, the load/store interlock, health records
   * - Distributor
     - dv/unit/dist
     - CONV_FWD, CONV_BWD, CONV_WGRAD and OUTER against the formulas, with a model of the array
       protocol and of the transposed and combined writeback descriptors
   * - Scratchpad, vector path
     - dv/unit/spad, dv/unit/vec
     - Arbitration and latency, every vector operation
   * - Register file
     - dv/unit/regs
     - Reset values, access types, PSLVERR on unmapped and unaligned offsets, every interrupt cause,
       the counters, and the same-cycle outcomes of the interface specification, with the
       command processor and update unit played by the testbench
   * - Writeback
     - dv/unit/wb
     - Random descriptors in row order, combine, transpose and both, BF16 and FP32, partial rows,
       columns and phases, row and column tiles at N = 4, random and frozen grants, screening and
       completions, at N = 4 and N = 16. Expected words come from the descriptor rules in the
       testbench. The drain rate with every grant given must be at least 0.99 vectors a cycle, and
       0.95 for transposed groups.
     - CONV_FWD, CONV_BWD, OUTER, FC_FWD and FC_BWD against the formulas, with models of the
       array in both modes, of the combining and transposing writeback and of the mode B column
       buffers and credits, and the mode switch rules in any command order, at N = 4 and N = 16
   * - Scratchpad, writeback, vector path
     - dv/unit/spad, dv/unit/wb, dv/unit/vec
     - Arbitration and latency, descriptors and screening, every vector operation

Simulation speed
----------------

The N = 16 top level simulates at about 2,500 to 3,900 cycles per second on one core of the
development machine, measured by the speed test (``make -C dv/tb run TEST=speed``) on eight
full-map forward convolutions. A 200-step run of about 30,000 cycles a step is therefore about 30
minutes and is sized as a long run outside the default CI list.

Mutants and formal proofs
-------------------------

The mutation table and its rules are in doc/mutants.rst, the proofs in doc/formal.rst.
