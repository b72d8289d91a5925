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
model on random array commands, and the top-level test conv_fwd_fp32 runs it on the RTL.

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
     - CONV_FWD, CONV_BWD and OUTER against the formulas, with a model of the array protocol
   * - Scratchpad, writeback, vector path
     - dv/unit/spad, dv/unit/wb, dv/unit/vec
     - Arbitration and latency, descriptors and screening, every vector operation

Simulation speed
----------------

The N = 16 top level simulates at about 2,500 to 3,900 cycles per second on one core of the
development machine, measured by the speed test (``make -C dv/tb run TEST=speed``) on eight
full-map forward convolutions. A 200-step run of about 30,000 cycles a step is therefore about 30
minutes and is sized as a long run outside the default CI list.

Synthesis and layout
--------------------

The OpenROAD flow on ASAP7 runs one unit at a time from the top Makefile and is not part of CI.
syn/constraint.sdc sets the 1.876 ns clock and gives every input and output half a cycle, so a unit
run at its own ports cannot close a path that goes from an input port straight to an output port.
We keep such paths out of the units for that reason. ``make synth`` stops after synthesis and times
the netlist without wires, and ``make pnr`` runs through detailed routing and reports the slow (WC)
and fast (BC) corners.

.. list-table::
   :header-rows: 1

   * - Result
     - Figure
     - Target
   * - Update unit after clock tree synthesis, size
     - 67,997 cells and 9,238 µm² after synthesis, 10,182 µm² after CTS
     - ``make pnr UNIT=qn_upd``
   * - Update unit after CTS, worst setup slack (WC / BC)
     - −69 ps / −34 ps, on the cmd_upd_valid to upd_idle feedthrough, and +182 ps (WC) between
       registers
     - ``make pnr UNIT=qn_upd``
   * - Update unit after CTS, worst hold slack (WC)
     - −260 ps from the cmd_upd_fault input, and +65 ps between registers
     - ``make pnr UNIT=qn_upd``

These figures come from a run of the state before the upd_idle feedthrough was removed and the
writeback words were registered, and they use placement parasitics. A hold figure on an input port
is not meaningful at unit level, because the port has a minimum delay of zero while the clock
reaches the flops about 420 ps late. The full-size synthesis (``make synth UNIT=qn_top``) has not
finished yet.

``make elab`` also fails when an output port shares a net with an asynchronous reset, which is how
axi_bready used to be driven.

Mutants and formal proofs
-------------------------

The mutation table and its rules are in doc/mutants.rst, the proofs in doc/formal.rst.
