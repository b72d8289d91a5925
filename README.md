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

It runs `lint` (Verilator -Wall and slang on the N = 16 and N = 4 builds, the bound checkers, and
the storage wrappers with their macro models),
`elab` (Yosys reads the whole design through slang and through its own Verilog front end, which
synthesis uses, and checks for latches, loops, undriven and multiply driven nets, and for an output
port on an asynchronous reset net), `test` (the model self-check, the unit
testbenches and the top-level tests with assertions on, several at a time), `coverage` (the N = 4
top-level tests again on a model with line, branch and cover-point counts), `formal` (the decided
SymbiYosys proofs and witnesses) and `mutants` (the mutation table of doc/mutants.rst, including an
eqy proof and the SymbiYosys proofs). Verilator 5.052, slang, Yosys with read_slang, sby with yices, eqy,
g++, GNU time and Python 3 with numpy and ml_dtypes are needed. `make -C dv/tb long` runs the long
top-level tests (sigmoid_sweep, util_step, train200, stream_soak, stream_soak_step_errors,
stream_soak_reset).

Outside CI, `make synth UNIT=<unit> ARRAY_DIM=16` and `make pnr UNIT=<unit>` run the OpenROAD flow
on ASAP7 from `$FLOW_HOME`, one unit at a time. `make synth UNIT=qn_top` synthesizes every unit
once (the PE mapped once), buffers each netlist and times the stitched design in one OpenSTA run,
with a table of cells, area and worst slack per unit and the worst paths between units.
`make pnr` ends with `make pnr-corners`, which prints the router's DRC count, the unrouted nets and
the worst setup and hold slack at the slow (WC) and fast (BC) corners, and fails unless all are
clean. `make gls UNIT=qn_upd` and `make gls UNIT=qn_top ARRAY_DIM=4` run the gate-level checks
on a synthesized netlist.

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
| CONV_FWD and CONV_BWD alone on a 16-to-16 channel 32×32 layer at N = 16, active MACs over N²·PERF_CYC (target: CONV_BWD at K = 5 and 7 at least 80% of CONV_FWD) | K = 3: 0.909 against 0.924. K = 5: 0.904 against 0.914 (99%). K = 7: 0.881 against 0.890 (99%). Bit-exact against the model | `make -C dv/tb run TEST=perf_conv_bwd_large_k` |
| CONV_WGRAD alone, 16 output channels, 32×32 maps, N = 16, active MACs over N²·PERF_CYC | 3, 8 and 24 input channels: 0.356, 0.690 and 0.764 at K = 3, 0.696, 0.798 and 0.832 at K = 5, with a ragged last pass as one block and one sweep (N = 4 figures in doc/verification.rst) | `make -C dv/tb run TEST=perf_conv_wgrad` |
| Two-layer fully connected steps at N = 16 (256-64-16 on 16 images and 32-32-16 on 8 images) | FC_BWD with FP32 output costs 0.43% of the 256-64-16 step against BF16 output, and FC_FWD blocks under 64 features wait 1.27% of the 32-32-16 step | `make -C dv/tb run TEST=perf_fc_step` |
| STEP_SKIPPED after the scratchpad write of the flagged gradient word, for CONV_BWD, CONV_WGRAD, MSE_GRAD, a load inside a step and an overflow (target 64) | 4 cycles in every case, at N = 16 and N = 4 | `make test` (skip_latency, skip_latency_wgrad) |
| Sigmoid and derivative at the top level against double precision, 131,073 FP32 points on [−16, 16] (targets 1e-6 and 2e-6) | 2.78e-7 and 2.75e-7 | `make -C dv/tb run TEST=sigmoid_sweep` |
| Customer corner cases: NaN in the last lane of the last tile, kernel equal to its map and one larger, SLVERR inside the master store burst, rst_n during COMMIT, every bad commit table entry, commit tables of 1 and 2 entries ending on the last data word, of 256 entries at words 0 and 5888, and of 256 entries one word past the data region, loss-scale limits | pass at N = 16 (rst_n during COMMIT at N = 16 only) and N = 4 | `make test` (corner_*) |
| Registers: reset values, access types, PSLVERR, interrupt causes with enables, counters, same-cycle APB and hardware updates, reads that sample the register in their setup cycle (updates at the end of the setup and of the access cycle not seen) | pass | `make test` (regs, regs_*) and `make test-unit` (dv/unit/regs) |
| Random mixed command streams (every command kind, overlapping scratchpad regions, stores and reloads that hit the same memory beats again between checks, soft resets while commands run including a running COMMIT, random AXI timing, malformed commands, SLVERR and DECERR inside and outside steps, ring fetch errors, non-finite and overflowing gradients) | bit-exact against the model with a scratchpad and master check every 30 commands, sampled array results within the NumPy bound. 135 runs at N = 4 and 20 at N = 16 passed with the final generator | `make test` (stream_*), `make -C dv/tb long` (stream_soak_reset) |
| CTRL.ABORT inside a COMMIT: as COMMITTING rises, 8 cycles later, and after the record write has started | the first two skip the step with cause [10] and keep the masters, the last commits and sets the pending flag, against the model. The first two fail on the previous RTL | `make test` (ctrl_abort_commit) |
| CTRL.ENABLE, or a second SOFT_RESET, written while a soft reset drains behind a convolution | the write is ignored, and after the resume only the commands from RING_TAIL to RING_HEAD run, each once, against the model. Both tests fail on the previous RTL | `make test` (ctrl_soft_reset_enable, ctrl_soft_reset_repeat) |
| Ring fetches when ENABLE is cleared and set again with a moved RING_BASE, and across a soft reset, while a fetch is planned | no ring fetch is accepted on AXI while ENABLE is 0 or the soft reset runs, and the later fetches lie in the current ring from RING_TAIL. Both tests fail on the previous RTL | `make test` (ring_fetch_enable, ring_fetch_soft_reset) |
| STATUS read 1 to 4 cycles after a RING_HEAD, CTRL.ENABLE or CTRL.HALT_CLEAR write that leaves commands to fetch | BUSY 1 in every read, HALTED as written, PERF_CYC counting from the write, IDLE when the ring drains. Fails on the previous RTL (BUSY 0 up to two cycles late) | `make test` (busy_after_doorbell), `make test-unit` (dv/unit/regs) |
| CTRL.ENABLE set and cleared again over one unfetched NOP, 0 to 32 idle cycles between the writes, at read latencies of 12, 20 and 64 cycles | with no ring AR on AXI every STATUS read after the clearing write has BUSY 0, IDLE is raised once and PERF_CYC counts no more than the pulse. With an AR, BUSY falls once after its beats are dropped, RING_TAIL stays and ENABLE set again runs the NOP once. Fails on the previous RTL (BUSY 1 up to four cycles late) | `make test` (busy_enable_pulse), `make test-unit` (dv/unit/cmd, dv/unit/regs, dv/unit/dma) |
| RING_LOG2 shrinking the ring from 64 to 16 commands with RING_TAIL at 47, and again after an idle soft reset and after one that drops a STORE | RING_TAIL reads 15 (and the reduced kept tail), every ring fetch lies in the 256 bytes of the smaller ring, and the STOREs run once each, against the model. Fails on the previous RTL (ring read at 0x1002E0) | `make test` (ring_size_shrink), `make test-unit` (dv/unit/cmd, dv/unit/regs) |
| Firmware moving RING_TAIL or RING_BASE while a ring fetch is outstanding (ENABLE cleared and set again before the beats return) | only the commands at the new tail run, against the model. Both tests fail on the previous RTL | `make test` (review_tail_move_in_flight, review_base_move_in_flight) |
| Writeback unit testbench with mode B (FC_BWD) columns: BF16 and FP32, ACC, partial columns, one to four neuron groups, slow and frozen ports, FC_BWD commands with and without the distributor's gap between them | pass at N = 16 and N = 4, column write rate 1.000 words a cycle with and without the gap | `make test-unit` (unit-wb-16, unit-wb-4) |
| Writeback transpose tile store in 16 skewed register-file banks (4 at N = 4) against a C++ transpose: wide, combining and passed groups, a group filling while the previous one is read, random stalls | pass at N = 16 and N = 4, back-to-back groups with no gap (272 vectors in 272 cycles at N = 16) | `make test-unit` (unit-wbt-16, unit-wbt-4) |
| Random single commands on the distributor testbench (K up to 16, COUT up to 64, IN and OUT up to 1,024, OUTER with and without ACC) under five stall profiles | 1,120 runs at N = 4 and N = 16 pass | `dv/unit/dist/sweep.py` on the binary of `make test-unit` |
| Reset from random initial state, seeds 1 to 8 (regs, conv_layer, soft_reset, hard_reset, corner_reset_commit at N = 4), the harness setting the reset synchronizers released at time 0 | 40 of 40 runs pass | `make -C dv/tb run TEST=name ARRAY_DIM=4 SEED=k` |
| Line, branch and cover-point coverage of rtl/ over the N = 4 top-level tests (target 90%) | lines 100.0% (2,187 of 2,188, 19 excluded with reasons in dv/cov/exclusions.txt), branches 99.8% (647 of 648), 32 of 32 cover points hit | `make coverage` |
| CI on 8 cores (`bash .ci/run` on a clean clone): lint, elab and test (aim about ten minutes), and the whole run with coverage, formal and mutants (aim about thirty) | lint 27 s, elab 50 s, test 261 s (5 min 38 s together), coverage 175 s, formal 117 s (22 tasks), mutants 1,147 s (the eqy proof of m24 and its failing variant take 18 minutes of it). Whole run 29 min 42 s, with no layout beside it | `make ci` |
| Simulation speed of the N = 16 top level | 2,600 to 4,200 cycles/s | `make test` (speed) |
| Register file on ASAP7 at 533 MHz, laid out alone, reset ports timed for recovery and removal | 4,979 cells, 608 µm², every net routed with 0 router DRC violations. Setup slack +390.3 ps (WC) and +685.9 ps (BC), hold slack +57.1 ps (WC) and +33.9 ps (BC), core reset recovery +731.6 ps and removal +57.1 ps (WC) | `make pnr UNIT=qn_regs` |
| Update unit on ASAP7 at 533 MHz, laid out alone, reset ports timed for recovery and removal | 42,591 cells, 5,573 µm², every net routed with 0 router DRC violations (13.7 GB peak, 58 minutes on 8 cores). Setup slack +83.9 ps (WC) and +634.6 ps (BC), hold slack +62.5 ps (WC) and +27.1 ps (BC), reset recovery +706.4 ps and removal +87.0 ps (WC) | `make pnr UNIT=qn_upd` |
| Vector sequencer on ASAP7 at 533 MHz, laid out alone, reset ports timed for recovery and removal | 41,295 cells without fill and tap cells, 5,964 µm², every net routed (41,548) with 0 router DRC violations (14.7 GiB peak, 46 minutes on 8 cores). Setup slack +481.7 ps (WC) and +696.1 ps (BC), hold slack +70.7 ps (WC) and +37.0 ps (BC), reset recovery +732.2 ps and removal +98.8 ps (WC) | `make pnr UNIT=qn_vseq` |
| Reset controller on ASAP7 at 533 MHz, laid out alone | 42 cells without fill and tap cells, 6 µm², every net routed with 0 router DRC violations. Setup slack +723.4 ps (WC) and +841.9 ps (BC), hold slack +67.0 ps (WC) and +27.5 ps (BC) | `make pnr UNIT=qn_rst_ctrl` |
| Synthesized update unit (1,361 flops with and 4,395 without reset): X start in Icarus with the ASAP7 cell models, and the netlist in place of rtl/upd in the N = 4 top | every control and register output known in each of the 80 cycles after reset release (the same run without reset fails as it must). step_fc passes against the model | `make gls UNIT=qn_upd` |
| Whole top at N = 4 from the stitched synthesis of this release's RTL (1,121,349 cells and 50 macros in its timing report): X start in Icarus with the ASAP7 cell functions and the macro models | every control output of qn_top known after reset release; without reset 710 unknown output samples, so it fails as it must (Icarus compile 512 s and 6.0 GB, beside the CI run) | `make gls UNIT=qn_top ARRAY_DIM=4 GLS_TARGET=xstart` |
| The whole design at N = 4 on ASAP7 from this release's RTL, as below, with the flop reset pins as timing ends | no negative setup slack. Worst path between units +288.4 ps (scratchpad grant path into qn_dist), worst inside a unit +349.7 ps (qn_cmd), reset release into every unit at least +720.1 ps, top inputs +333.2 ps and outputs +732.3 ps. 1,121,349 cells | `make synth UNIT=qn_top ARRAY_DIM=4` |
| The whole design at N = 16 on ASAP7 from this release's RTL, slow corner, ideal clock and no wires, each unit synthesized once and buffered to 16 loads, the stitched netlist timed in one run with the flop reset pins as timing ends (target 533 MHz) | no negative setup slack. Worst path between units +273.7 ps (the scratchpad grant path from qn_dist through qn_spad back into qn_dist), worst inside a unit +349.7 ps (qn_cmd), reset release into every unit at least +663.3 ps, writeback stall enable +941.3 ps, top inputs +307.3 ps and outputs +732.3 ps. 2,826,204 cells and 470,703 µm² with the macros. Per-unit figures in doc/verification.rst | `make synth UNIT=qn_top ARRAY_DIM=16` |
| Yosys elaboration check of qn_top on one thread | 10 of 10 runs passed with the same log | `make elab` |
| Commit gate of qn_upd (no word reaches the writeback outside pass 2 of a clean step), for any table and gradient data | proved, unbounded (k-induction) | `make formal` |
| COMMIT step bounds (COMMIT 5 cycles, SKIP, SCALE, RECORD and PUBLISH 1 each, RECORD_WAIT at most 8, a table entry at most 11, scaling 12, a norm step at most 7 with at most 3 Newton iterations, the whole norm sequence at most 164) | proved, unbounded (k-induction) | `make formal` |
| COMMIT length for a table of one or two entries of 16 elements (two gradient words each), each port stalled for at most 2 cycles: the health record request comes within 330 cycles for one entry and 457 for two, and within 86 and 141 when the COMMIT skips at the table check or after pass 1 | proved for every such COMMIT, in parts cut at the start of NORM, of pass 2 and of its second entry (abc bmc3 runs past each deadline, k-induction through NORM) | `make formal` |
| Scoreboard ordering, DMA read slots (each slot released two cycles after its last beat, so each read is returned exactly once) | proved, unbounded (abc pdr, k-induction) | `make formal` |
| Mutation table, 58 deliberate one-line faults (31 drawn, 27 written by hand for later changes) | 49 killed, 8 proved equivalent, each proof's failing variant failing as it must (m24 with eqy, m13 with a SymbiYosys miter of qn_wb from reset, m27 and m28 with miters of qn_vseq, m48 to m50 with miters of qn_cmd_fetch under the rule that RING_LOG2 is written only while ENABLE is 0, m57 with the same miter and a model of the qn_dma side of the fetch handshake), 1 waived (m33, below) | `make mutants` |

## Known issues

| Issue | Reason |
| --- | --- |
| CONV_BWD with K ≥ 12 runs at less than half the CONV_FWD rate (23.5% against 53.2% at K = 12, 16-channel 32×32 layer, N = 16, distributor testbench) | From K = 12 on the kernel transposer moves one output channel a unit and needs N scratchpad reads for every kernel word, which the two read ports cannot give in the four cycles the word is used. Without stalls CONV_BWD comes within two points of CONV_FWD up to K = 8, and K = 9 reaches 87% of it. |
| A CONV_WGRAD pass with fewer than 4N slots still costs a whole sweep of the map (3 input channels at K = 3: 0.356 of the array rate at N = 16, 2 channels 0.259 on the distributor testbench) | Every pass is now one block and one sweep. A slot in sequential order owns one phase accumulator of its PE and takes one term per quad, so a short pass leaves phases idle. Packing more terms into such a pass would change the accumulation order of the specification. |
| The top-level timing has no wires and an ideal clock, and its worst path, the scratchpad grant path, keeps +274 ps for them | The grant path runs from a requester's register through the bank hash, the 16 bank arbiters and the grant OR of qn_spad to the requester's next state, and qn_spad is 98,386 µm² with 32 macros. The unit run of qn_spad alone still shows −671 ps, because there the path runs from an input port to an output port against two half-cycle budgets. A balanced grant OR (about 100 ps) and bank numbers registered in the requesters (about 180 ps) are the fixes if layout shows it short. |
| Only qn_regs, qn_upd, qn_vseq and qn_rst_ctrl have been laid out to the end | The other units are above 60,000 cells or carry macros and were not started, one layout at a time on a 23 GB machine (qn_vseq at 41,295 cells took 14.7 GiB). qn_vec (265,593 cells in the top-level synthesis) will need to be laid out as its sub-units. |
| The unit_rst_n output of qn_rst_ctrl is one INVx1 that drives the first reset buffers of ten units | The unit run of qn_rst_ctrl sees no load on its output, so nothing sizes the driver. It takes 792 ps of the worst reset release path at N = 4, which still has +720.1 ps. A layout of the top would buffer the net. |
| A ring fetch whose AR is presented at the edge at which ENABLE falls is still accepted | The AR was raised with fetching on and cannot be withdrawn under AXI. Its beats are dropped with those of every fetch outstanding when ENABLE falls, so no command runs from it, and STATUS.BUSY stays set until they are. `make -C dv/tb run TEST=ring_fetch_enable_edge` fails on it and is left out of `make test`. |
| A RING_HEAD write that moves the head back while ENABLE is 1 does not withdraw a burst already planned past the new head | The specification does not say whether firmware may take back commands it has rung. The fetcher plans from a count that trails RING_HEAD by two cycles and withdraws bursts only when fetching stops, so such a burst still goes out, its commands run and the tail passes the head (a_tail_head of qn_cmd_fetch_chk fires). Found with a scratch top-level case that is not kept. |
| The whole N = 4 top has not run a test against the model at gate level, and no gate-level run has delays | `make gls UNIT=qn_top ARRAY_DIM=4` compiles the stitched netlists of `make synth UNIT=qn_top ARRAY_DIM=4` in Icarus and passes the X start, but its Verilator harness build of the whole top (about 10 GB and an hour, estimated from partial runs) has not been run. With the qn_regs, qn_cmd, qn_dma and qn_upd netlists and the rest as RTL, conv_layer passes against the model (`make gls ... RTL_PARTS=...`, on the RTL at the start of this release's work). Routed netlists need models of their filler and tap cells. |
| The specification does not say whether the ranges of a commit table may overlap: the MASTER ranges of two entries, or a COPY range and the table or the gradients of the same or a later entry | The model reads the table once at the table check, while qn_upd reads it again in pass 1 and pass 2 (microarchitecture document, section Update unit), so a table whose ranges overlap may give other results in the model and the design. corner_commit_table and the stream generator keep every range apart. The tables of the other tests have not been checked for overlap. |
| The register-file macros are assumed to hold their read data while ren_in is low | The transpose tile store and the FIFOs of qn_fifo_rf rely on it. The fakeregfile Liberty files give no function, so only our own simulation models state it. |
| The COMMIT length is proved for tables of up to two entries of 16 elements only, and the per-load accounting of qn_dma_rd holds for 16 cycles only | abc bmc3 decides pass 2 only in runs that start in it, so a larger table needs a further cut for every entry. The reference outcome of a table and its gradients is checked only by the bounded `full` task of `long`, which found no counterexample through frame 115 of 170 on this RTL before it was stopped, and `reach_write` was not run. The accounting bound covers about two loads. |
| The mutant m33 (a direct mode B vector written ahead of the second group adder's sum to the same slot of qn_wb_b) survives and is waived | Under the two-column credit rule a tile takes a new column only after its previous one has drained, so the two writes should never meet in one cycle, and no test can send them. That the writer priority is redundant is argued, not proved. A development miter of qn_wb_b under the credit rule was reduced to constants by ABC scorr in 24 minutes, too long for CI, and it is neither reviewed nor kept. |
| `make elab` runs Yosys on one thread | The multithreaded opt_clean of this Yosys crashed at random on the flattened qn_top. |
| The stream tests compare LS_EXP only after a COMMIT whose gradients the model knows | The stream generator avoids reading words that an imprecise error may have changed, so the model knows the outcome of every COMMIT it compares. |
| Some assertions of qn_wb_transpose_chk restate the RTL they check | Its bank read and collision checks follow from the lines that drive them, so they cannot fail first. The checker also asserts that a forwarded word belongs to the group being read, which they do not imply. |
| Only the writeback unit testbench runs FC_BWD commands without the distributor's gap | The top-level distributor keeps its gap, so two mode B column completions in one cycle occur in the unit testbench only (directed pairs at N = 4). |
| rtl/top/qn_top.v has 809 lines against the split rule of about 600 lines of logic | It holds no logic, only the declarations of 199 nets between the units and the eleven unit instances, so splitting it would only move wiring into another level. Every other RTL file has fewer than 600 lines that are not blank or comments. |
