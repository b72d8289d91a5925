# Quadrant-NPU

Quadrant-NPU is a 256-MAC training engine for small convolutional networks. It runs forward,
backward and weight-update passes with BF16 operands, FP32 accumulation and FP32 master weights out
of a 256 KiB scratchpad. Firmware writes 128-bit commands into a ring in system memory, tensors move
over one AXI4 256-bit manager port, and firmware controls the engine through an APB register port
and one interrupt. COMMIT changes the masters only after a step with no non-finite value, no
overflow and no fault. Otherwise the masters stay bit-identical and the loss scale halves.

```
             APB ───► qn_regs ◄──────────── status, health, errors, counters
                         │ ring pointers, loss scale, clip
                         ▼
 AXI4 ◄──► qn_dma ◄── qn_cmd ──┬─► qn_dist ──► qn_array (16×16 PEs) ──► qn_wb ──┐
             ▲   ▲             ├─► qn_vseq ──► qn_vec (8 FP32 lanes) ──► qn_wb ──┤
             │   └ ring fetch  └─► qn_upd (health gate, COMMIT) ───────► qn_wb ──┤
             ▼                                                                  ▼
           qn_spad: 16 banks of two 256×256 SRAM macros, 6 read and 4 write ports
```

The interface specification is [doc/interface.rst](doc/interface.rst). The unit interfaces are in
[doc/microarchitecture.rst](doc/microarchitecture.rst), the design review in
[doc/design_review.rst](doc/design_review.rst), the verification plan in
[doc/verification.rst](doc/verification.rst) and the formal proofs in
[doc/formal.rst](doc/formal.rst). Software sees the block through [sw/qn_regs.h](sw/qn_regs.h).

## Features

- Command ring with burst fetch into reserved queue entries, pipelined validation of every field
  with cause codes, an 8-entry scoreboard with read-after-write, write-after-read and
  write-after-write checks, in-order dispatch to four unit queues, STEP_BEGIN and COMMIT barriers,
  abort, fetch-error halt and resume, and soft reset with drain.
- DMA with 32 outstanding 8-beat reads, 16 outstanding write bursts, 2-D and 3-D strides on both
  sides, 4 KiB splitting, FP32/BF16 conversion, SLVERR and DECERR handling and a load/store
  interlock on overlapping memory.
- 16×16 PE array (4×4 for layout) with two-stage BF16 multipliers, four-stage FP32 adders, four
  rotating accumulators per PE, a shadow chain for drain and preload, and mode B column adder
  trees.
- Distributor running 3×3 (any K up to the map) row convolutions forward and backward data, with
  row bands, per-edge padding and a kernel transposer for the backward pass.
- Writeback with the phase combine, BF16 conversion, screening of every word in its format and
  two array-side write ports.
- Vector unit with bias add and gradient, ReLU, sigmoid (piecewise fifth-order polynomial) and
  their derivatives, max and average pooling forward and backward, the MSE loss gradient with the
  loss scale, SCALE, ADD and format conversion.
- Update unit with sticky health flags, gradient norm in four interleaved sums, reciprocal square
  root by seed table and Newton iterations, clipping, loss-scale control and the gated commit of the
  masters and their BF16 copies.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs `lint` (Verilator -Wall and slang on the N = 16 and N = 4 builds, and the bound checkers),
`elab` (Yosys reads the whole design and checks for latches, loops, undriven and multiply driven
nets) and `test` (the model self-check, the unit testbenches and the top-level tests with
assertions on). Verilator 5.052, slang, Yosys with read_slang, g++ and Python 3 with numpy and
ml_dtypes are needed. `make mutants` runs the mutation table (doc/mutants.rst). `make formal` runs
the SymbiYosys proofs. `make synth UNIT=qn_top` and `make pnr UNIT=<unit> ARRAY_DIM=4` run the
OpenROAD flow on ASAP7 from `$FLOW_HOME` and are not part of CI.

## Results

Each figure names the make target that measured it.

| Result | Figure | Target |
| --- | --- | --- |
| Convolution layer step, bit-exact against the model | see below | `make test` |

## Known issues

| Issue | Reason |
| --- | --- |
| CONV_WGRAD, FC_FWD, FC_BWD and OUTER are not built in the distributor | Not built yet. The command processor accepts them as the specification says, and they must not be issued. |
| The writeback has no transpose mode and no mode B result path | Not built yet, needed by the fully connected passes and the weight gradient. |
