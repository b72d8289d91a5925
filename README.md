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
  trees with stationary registers.
- Distributor with three sequencers: row convolutions forward and backward data (any K up to the
  map) with row bands, per-edge padding and a kernel transposer, and the outer product with its
  FP32 target preloaded; the Toeplitz weight gradient with skewed input windows, inactive lanes on
  padding taps and gradient accumulation through preloads; and the fully connected passes, forward
  in mode A and backward data in mode B, with the mode switch interlock.
- Writeback with the phase combine, transposed tiles, word assembly over lane and row tiles at
  N = 4, the mode B column buffer, BF16 conversion, screening of every word in its format and two
  array-side write ports.
- Vector unit with bias add and gradient, ReLU, sigmoid (piecewise fifth-order polynomial) and
  their derivatives, max and average pooling forward and backward, the MSE loss gradient with the
  loss scale, SCALE, ADD and format conversion.
- Update unit with sticky health flags, gradient norm in four interleaved sums, reciprocal square
  root by seed table and Newton iterations, clipping, loss-scale control and the gated commit of the
  masters and their BF16 copies.
- Register file with the complete map of the interface specification, interrupt causes with
  enables, performance counters (cycles, array busy cycles, active MAC operations) and PSLVERR on
  unmapped addresses.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs `lint` (Verilator -Wall and slang on the N = 16 and N = 4 builds, and the bound checkers),
`elab` (Yosys reads the whole design and checks for latches, loops, undriven and multiply driven
nets, and for an output port on an asynchronous reset net), `test` (the model self-check, the unit
testbenches and the top-level tests with assertions on, several at a time), `coverage` (the N = 4
top-level tests again on a model with line, branch and cover-point counts), `formal` (the decided
SymbiYosys proofs and witnesses) and `mutants` (the mutation table of doc/mutants.rst, including one
eqy proof). Verilator 5.052, slang, Yosys with read_slang, sby with yices, eqy, g++, GNU time and
Python 3 with numpy and ml_dtypes are needed. `make -C dv/tb long` runs the long top-level tests
(sigmoid_sweep, util_step, train200, stream_soak, stream_soak_step_errors). `make synth UNIT=qn_top` and `make pnr UNIT=<unit> ARRAY_DIM=4` run the OpenROAD flow on
ASAP7 from `$FLOW_HOME` and are not part of CI.

## Results

Each figure names the make target that measured it. Figures not listed here have not been
measured yet (see Known issues).

| Result | Figure | Target |
| --- | --- | --- |
| One training step of a 16-to-16 channel 3×3 layer on two 32×32 images in bands of 8 rows (forward, loss gradient, backward data, CONV_WGRAD accumulated over every band and image, COMMIT of kernel and bias) | masters and BF16 copies bit-exact against the model, every array result within the NumPy bound | `make test` (step_conv) |
| One training step of a pair of fully connected layers (FC_FWD, FC_BWD, OUTER with ACC, COMMIT of both weight matrices) | bit-exact against the model, within the NumPy bound | `make test` (step_fc) |
| CONV_WGRAD, 10 directed and 6 random shapes with and without ACC | bit-exact against the model, every dot product within K·2^−24·Σ\|a·b\|, at N = 16 and N = 4 | `make test` (conv_wgrad) |
| FC_FWD and FC_BWD, 8 shapes each (1 to 16 images, ACC, BF16 and FP32, chained FC_BWD for 40 and 20 neurons) | bit-exact against the model, 16 of 16 within the NumPy bound, at N = 16 and N = 4 | `make test` (fc_fwd, fc_bwd) |
| Convolutions, FC_FWD and FC_BWD back to back across mode switches | bit-exact against the model at N = 16 and N = 4 | `make test` (mode_switch, mode_switch_fc, corner_mode_switch) |
| OUTER with and without ACC, IN and OUT not multiples of 16 (13 cases) | bit-exact against the model, 13 of 13 within the NumPy bound, at N = 16 and N = 4 | `make test` (outer) |
| CONV_FWD K 1 to 16 and CONV_BWD K 1 to 16, maps up to 64 columns, kernels as large as their map | bit-exact against the model, every case within the NumPy bound | `make test` (conv_random, conv_random_bwd_wide, conv_bwd_large_k) |
| 16-to-16 channel 3×3 layer on 32×32 maps in bands of 8 rows, two images, with the vector passes | bit-exact against the model at N = 16 and N = 4 | `make test` (conv_layer) |
| Every forward dot product of a full-map layer against the float64 NumPy reference | 16,384 of 16,384 within K·2^−24·Σ\|a·b\| | `make test` (conv_fwd_fp32) |
| 200 training steps of a network of two 3×3 convolutions and two fully connected layers (train200, 8,413,342 cycles) | loss within 2.66% of NumPy at every step (tolerance 10%), every register and memory check against the model matching | `make -C dv/tb run TEST=train200` |
| Active-MAC utilization over one training step of a 16-to-16 channel 3×3 layer on 32×32 maps at mini-batch 16, 200-cycle memory latency (target 75%) | 79.2% (CONV_FWD and CONV_BWD passes 95.5%, CONV_WGRAD passes 86.1%) | `make -C dv/tb run TEST=util_step` |
| Active-MAC utilization, eight forward 3×3 convolutions 16→16 on 32×32 maps | 91.9% | `make test` (speed) |
| STEP_SKIPPED after the scratchpad write of the flagged gradient word, for CONV_BWD, CONV_WGRAD, MSE_GRAD, a load inside a step and an overflow (target 64) | 4 cycles in every case, at N = 16 and N = 4 | `make test` (skip_latency, skip_latency_wgrad) |
| Sigmoid and derivative at the top level against double precision, 131,073 FP32 points on [−16, 16] (targets 1e-6 and 2e-6) | 2.78e-7 and 2.75e-7 | `make -C dv/tb run TEST=sigmoid_sweep` |
| Customer corner cases: NaN in the last lane of the last tile, kernel equal to its map and one larger, SLVERR inside the master store burst, rst_n during COMMIT, every bad commit table entry, loss-scale limits | pass at N = 16 (rst_n during COMMIT at N = 16 only) and N = 4 | `make test` (corner_*) |
| Registers: reset values, access types, PSLVERR, interrupt causes with enables, counters, same-cycle APB and hardware updates | pass | `make test` (regs, regs_*) and `make test-unit` (dv/unit/regs) |
| Random mixed command streams (every command kind, overlapping scratchpad regions, random AXI timing, malformed commands, SLVERR and DECERR inside and outside steps, ring fetch errors, non-finite and overflowing gradients) | bit-exact against the model with a scratchpad and master check every 30 commands, sampled array results within the NumPy bound | `make test` (stream_*) |
| Writeback unit testbench with mode B (FC_BWD) columns: BF16 and FP32, ACC, partial columns, one to four neuron groups, slow and frozen ports | pass at N = 16 and N = 4, column write rate 1.000 words a cycle | `make test-unit` (unit-wb-16, unit-wb-4) |
| Reset from random initial state, seeds 1 to 8 (regs, conv_layer, soft_reset, hard_reset, corner_reset_commit at N = 4) | 40 of 40 runs pass | `make -C dv/tb run TEST=name ARRAY_DIM=4 SEED=k` |
| Line, branch and cover-point coverage of rtl/ over the N = 4 top-level tests (target 90%) | lines 93.4%, branches 80.5% (a miss, see Known issues), 30 of 32 cover points hit | `make coverage` |
| CI on 8 cores (`bash .ci/run` on a clean clone): lint, elab and test (aim about ten minutes), and the whole run with coverage, formal and mutants (aim about thirty) | 8 min 9 s and 25 min 40 s, every step passed | `make ci` |
| Simulation speed of the N = 16 top level | 2,600 to 4,200 cycles/s | `make test` (speed) |
| Update unit on ASAP7 at 533 MHz, third layout (qn_upd before its rename and split, same logic) | after clock tree synthesis: setup slack +6.8 ps at the slow corner (clock period minimum 1,869 ps). After global route: 78,622 cells, 10,385 µm², hold slack +1.1 ps, setup slack −166 ps on input-port paths (see Known issues). Not detail-routed | `make pnr UNIT=qn_upd` |
| Yosys elaboration check of qn_top on one thread | 10 of 10 runs passed with the same log | `make elab` |
| Commit gate of qn_upd (no word reaches the writeback outside pass 2 of a clean step), for any table and gradient data | proved, unbounded (k-induction) | `make formal` |
| COMMIT step bounds (COMMIT 5 cycles, SKIP, SCALE, RECORD and PUBLISH 1 each, RECORD_WAIT at most 8, a table entry at most 11, scaling 12, a norm step at most 7 with at most 3 Newton iterations) | proved, unbounded (k-induction) | `make formal` |
| Scoreboard ordering, DMA read slots (each slot released two cycles after its last beat, so each read is returned exactly once) | proved, unbounded (abc pdr, k-induction) | `make formal` |
| Mutation table, 30 deliberate one-line faults | 26 killed, 1 proved equivalent with eqy (m24), 2 waived, 1 open (m13) | `make mutants` |

## Known issues

| Issue | Reason |
| --- | --- |
| CONV_BWD with K > 4 runs far below the array rate (14% at K = 5, 5% at K = 7, N = 16, distributor testbench) | The kernel transposer reloads its RAM for every block in units of fewer than 16 output channels. The 3×3 rate is unchanged. |
| A last CONV_WGRAD pass of more than N slots that is not a multiple of N sweeps the map twice, and the split last pass stalls on its error stream | The combining writeback writes the same columns in every phase, so one block cannot describe such a pass, and the error stream keeps one word ahead. The 16-channel 3×3 layer has neither case at N = 16. |
| FC_BWD with FP32 output runs at half rate, and FC_FWD blocks shorter than 64 slots wait for the shadow chain | The mode B column buffer writes one word a cycle and the chain needs 4N shifts per block. Not measured on a workload. |
| The full-size synthesis (`make synth UNIT=qn_top ARRAY_DIM=16`) has no results | Two runs were made. With the slang front end every PE instance is mapped separately, and the run was stopped after two hours in ABC mapping. A second run with the Yosys Verilog front end (`SYNTH_HDL_FRONTEND=` on the make line) was stopped after 40 minutes, still in its generic optimization. No per-unit cell counts or worst paths are known. |
| The third layout of the update unit misses 533 MHz after global route by 166 ps (best figure: +6.8 ps setup after clock tree synthesis), and no unit has been detail-routed | The failing paths start at input ports. The constraint gives every input a minimum delay of 0 against a clock tree of about 400 ps insertion delay, so hold repair put long buffer chains on the input paths, which then miss setup against the half-cycle maximum input delay. A minimum input delay that includes the parent's clock insertion delay is the likely fix and has not been run. Detailed routing of about 79,000 cells did not finish within the session. |
| The writeback tile store (32 kbit) and the weight-gradient feed streams (about 33 kbit) are flops and have not been synthesized | Area and timing are unknown. syn/config.mk lets the flow keep register files of up to 32 kbit. |
| Module ports in rtl/cmd, rtl/vec, rtl/upd and the weight-gradient sequencer keep literal widths, and a few sized literals remain (`7'd1`, `[6:4]` slices in the weight-gradient walker) | A Verilog-2005 port list comes before the localparam include of its module. Every signal inside the modules uses named widths. |
| No proved bound on a whole COMMIT, and the per-load accounting of qn_dma_rd holds for 16 cycles only | The streaming states of pass 1 and pass 2 (walker STREAM, SETTLE, FINISH) are not bounded. The reference outcome of a table and its gradients is checked only by the bounded `long` target of dv/formal, which was not rerun on this RTL. The accounting bound covers about two loads. |
| Mutant m13 survives | It clears the grad flag of a discard descriptor. Only the overflow screen reads the flag, and its result reaches a port only with a word that writes or fences, which a discard group never does, so no test can kill it. eqy starts its induction from unreachable states and fails even on qn_wb_pack alone (every base case to depth 8 proved, every induction step failed), so a proof needs a model checker that starts from reset and spans qn_dist_issue and the writeback. |
| `make elab` runs Yosys on one thread | The multithreaded opt_clean of this Yosys crashed at random on the flattened qn_top. |
| The reset synchronizer model starts released in Verilator, and the testbench pulses rst_n once at time 0 | A random start at 0 leaves the flops behind it unreset until the first clock, which an asynchronous reset in silicon does not. The line is under `ifdef VERILATOR`. Verilator applies an asynchronous reset only on its edge, so the pulse clears the hold flop that gates the unit reset and the first real assertion is an edge on every seed. |
| qn_wb_b completes one mode B column a cycle and relies on the distributor's gap between FC_BWD commands for it | Two columns finishing in the same cycle would set only one tile-full flag and hang the writeback. The bound checker of qn_wb_b asserts that it never happens, and the writeback unit testbench fires it when the gap is removed. |
| The stream tests store each memory beat at most once per segment, and a COMMIT whose gradients the model does not know leaves LS_EXP compared | The write-after-write order of memory is left to the directed tests. The stream generator avoids reading words that an imprecise error may have changed, so the model knows the outcome of every COMMIT it compares. |
| Branch coverage of rtl/ is 80.5% against the 90% target, and two cover points are never hit (c_mode_a_to_b_results_queued, c_nonfinite_last_lane_fence) | The coverage flow is new and its gaps have not been worked through. Line coverage is 93.4%. The two points may need a test that holds mode A results in the writeback across a switch and a NaN in the last lane of a fenced word at N = 4, or a corrected condition. The misses are listed in dv/cov/known_misses.txt, so the flow fails on any other miss. |
