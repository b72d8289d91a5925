# qn_top testbench

The top-level testbench drives qn_top from C++ through Verilator. It plays firmware on the APB
port, system memory on the AXI port and runs the reference model (dv/model) on the same memory
image and command stream. When the engine goes idle we compare every memory byte that the model
knows in the regions a test stores to, the error, ring, step, loss-scale and health registers,
and the health records. A DUT write outside the declared store regions also fails the test.

The AXI memory (qn_axi_mem.h) answers after 200 cycles by default, stalls every channel at random
from a seeded generator, returns read data out of order and interleaved across IDs, and can inject
SLVERR or DECERR by address range. It checks the manager side of the protocol as the interface
specification states it (burst shape, 4 KiB and ring 256-byte boundaries, stable payloads, WLAST,
WSTRB, IDs) and any violation fails the test. Read data is taken, and writes land, at a random
cycle inside the legal window, so a load that races an older store to the same bytes shows up as a
mismatch sooner or later. The header has no Verilator dependency and can be bound to any unit
with the same axi_* port names through QN_AXI_BIND.

## Running

Builds go to build/tb (override with BUILD=dir). The RTL comes from rtl/qn_top.f.

```
make -C dv/tb build ARRAY_DIM=16
make -C dv/tb run TEST=conv_layer SEED=1
make -C dv/tb tests            # default list, prints "N passed, N failed"
make -C dv/tb long             # conv_layer_long, sigmoid_sweep, util_step, train200
make -C dv/tb selftest         # AXI memory and command builders, no RTL
make -C dv/tb modelcheck       # test streams on the model alone, no RTL
```

`make tests` and `make long` run JOBS tests at a time, each as its own process of the same
binary and each under a wall-clock limit of TEST_LIMIT seconds (1800 by default). The output of a
test goes to build/tb/logs_n16/<test>.log (logs_n4 at N = 4), and the runner prints one line per
test with its time, the last lines of every failing log and then "N passed, N failed". A crash, a
timeout or an exit without the PASS line counts as a failure.

A long test with a case list can run as several processes. `conv_random/4` in a test list runs
conv_random four times with `+shard=1/4` to `+shard=4/4`, and shard K takes the cases whose index
is K-1 modulo 4. Every shard draws the whole list and the same input data first, so a case sees the
same shape and addresses in any shard, and each shard must print its own PASS line
(`PASS conv_random shard 2/4`). A shard without a case, or a test that ignores `+shard`, fails.
conv_random, conv_random_bwd_wide and conv_bwd_large_k take `+shard`. The log of the second shard
is logs_n16/conv_random.2of4.log, and that shard is rerun with
`make run TEST=conv_random ARGS="+shard=2/4"`.

Verilation reruns only when the RTL, rtl/qn_top.f or dv/sva/qn_sva.f changes. The bound
checkers of dv/sva/qn_sva.f are compiled in with --assert, and a failing assertion fails the test.
A new tests_*.cpp file needs `make clean` once, because the generated makefile lists the harness
sources. RTL lint warnings are reported but not fatal (VLINT="-Wall" makes them fatal).
RTL_SEARCH=1 lets Verilator find modules that the file list does not name yet, and RTL_ROOT=dir
builds from an exported snapshot (for example `git archive HEAD rtl dv/sva`) instead of the
working tree.

Every test starts from `+verilator+rand+reset+2`. `+lenient_reset` turns failures seen while
rst_n is low into notes, so seeds whose random initial state trips a reset-time check can still
exercise the rest of a test.

fc_fwd and fc_bwd take `+case=N` to run one case of their list. A missing dv/numpy/qn_ref.py fails
them.

conv_random takes `+shape=OP,CIN,COUT,H,W,K,PAD,EDGE,FP32` to rerun one case (OP 16 for
CONV_FWD, 17 for CONV_BWD) and `+keep_going` to list every failing case, for example
`make run TEST=conv_random ARGS="+shape=16,1,1,1,5,1,0,0,1"`. Every case is also checked by
dv/numpy/qn_ref.py, and a test fails when the script cannot be read.

The stream tests generate a legal mixed command stream from +seed and check it segment by
segment. `+trace_stream` prints every command with the ring index and what the model did with it,
`+serial_stream` waits for idle after every command, and with it `+overlap_from=I +overlap_to=J`
lets only commands I to J-1 overlap, which narrows a failure down to the commands that must run
together. `+axi_verbose` prints every AW and AR the memory accepts, and a test that sets
`config.log_reads` finds every accepted AR with its cycle in `read_log`.

The skip latency tests read the write ports of the scratchpad through the public signals listed
in qn_tb.vlt. `make modelcheck` also runs the train200 stream on the model and compares its loss
curve with dv/numpy/qn_train.py.

conv_wgrad takes `+wgrad=CIN,COUT,H,W,K,PAD,EDGE,ACC` (EDGE in hex) to run one case, for
example `make run TEST=conv_wgrad ARGS="+wgrad=16,16,8,8,3,1,f,1"`.

conv_wgrad_ragged and conv_wgrad_ragged_random take `+case=N` to run one case of their list with
the same shape and data, for example `make run TEST=conv_wgrad_ragged ARRAY_DIM=4 ARGS="+case=3"`.
Each command runs alone between a PERF_CTRL clear and the counter reads, and the log gives its
PERF_MAC, PERF_CYC, PERF_BUSY and rate with the kind of its last pass. A streamed case pushes its
loads, commands and stores together and reports the counters of the whole stream. The NumPy
checks run in one Python process at the end of the test, and their list is kept in
build/tb/numpy_<test>_n<N>_<pid>/checks.txt.

## Tests

| Test | What it covers |
| --- | --- |
| regs | Reset values, access types, PSLVERR over the whole APB window, W1C, ABORT, soft reset while idle |
| regs_irq | Every interrupt cause from its event, irq against every enable, W1C of each cause |
| regs_held | Held LS_* writes and their replacement, e clamped at −126, ENABLE written with SOFT_RESET, RING_TAIL with ENABLE clear |
| regs_perf | PERF_MAC against the active products of a convolution, PERF_BUSY and PERF_CYC, CLEAR dropping its own cycle |
| regs_collide | W1C of IRQ_STATUS in the cycle hardware sets the cause, PEND_CLEAR against the pending flag at 46 offsets |
| regs_read_setup | Reads of IRQ_STATUS and PERF_CYC_LO whose register changes at the edge that ends the setup cycle (not seen) or at the edge that starts it (seen) |
| regs_read_access | A read of IRQ_STATUS whose cause is set at the edge that ends the access cycle (not seen), and reads right behind a write or a W1C |
| ring_fetch_enable | ENABLE cleared while the first of the two ring fetches of a doorbell is outstanding, RING_BASE moved, ENABLE set again. No ring fetch while ENABLE is 0, and every later one lies in the moved ring and starts at RING_TAIL |
| ring_fetch_soft_reset | The same with CTRL.SOFT_RESET. No ring fetch from the request until ENABLE is set again |
| ring_size_shrink | RING_LOG2 written to shrink the ring from 64 to 16 commands with RING_TAIL at 47, and again after an idle soft reset and after one that drops a STORE held behind a slow LOAD. RING_TAIL reads reduced, every later ring fetch lies inside the smaller ring and starts at the tail, and the STOREs written from there, across the wrap, run once each |
| ring_size_shrink_queued | RING_LOG2 written with ENABLE clear while two STOREs to one output word wait behind a slow LOAD, shrinking a ring of 64 with the LOAD at 15 and growing a ring of 16 with the LOAD at 14. RING_TAIL reads 2 and 1, the waiting STOREs run once each in ring order against the model without an error, and the next STOREs start at that tail inside the new ring |
| busy_after_doorbell | STATUS read 1 to 4 cycles behind a doorbell, a CTRL.ENABLE write and a CTRL.HALT_CLEAR write after a ring fetch error, PERF_CYC_LO behind a doorbell, BUSY falling and IDLE once the NOP has run |
| busy_enable_pulse | CTRL.ENABLE set and cleared again over one unfetched NOP, with 0 idle cycles and up between the writes, at read latencies of 20, 12 and 64 cycles. Without a ring fetch every STATUS read after the clearing write has BUSY 0, IDLE is raised once and PERF_CYC counts no more than the pulse. A fetch must be raised no later than the edge at which ENABLE falls, BUSY falls once as its beats are discarded, RING_TAIL stays and ENABLE set again fetches the NOP from RING_TAIL and runs it |
| ring_fetch_enable_edge | busy_enable_pulse, in which a ring AR raised at the edge that ends the clearing CTRL write (accepted one edge later) fails as well. Not in the default list, because it fails on the RTL of this release (see Known issues of the top README) |
| skip_latency | STEP_SKIPPED against the scratchpad write of the first flagged word, for CONV_BWD, MSE_GRAD, a load and an overflow |
| skip_latency_wgrad | The same for CONV_WGRAD (outside the default list) |
| sigmoid_sweep | SIGMOID and SIGMOID_BWD on 131,073 points of [−16, 16] against double precision (263,000 cycles, about 100 s at N = 16, so outside the default list) |
| pooling | MAXPOOL with ties, signed zeros, infinities and NaNs, its mask, MAXPOOL_BWD, AVGPOOL and AVGPOOL_BWD |
| util_step | Array utilization over a 16-image training step of a 3x3 layer, with the cycles of each pass class and the array idle time between them (outside the default list, about 540,000 cycles) |
| train200 | 200 training steps of a two-convolution, two-FC network against NumPy (outside the default list, about 42,000 cycles a step) |
| perf_conv_bwd_large_k | Rate of CONV_FWD and CONV_BWD of a 16-to-16 channel layer on 32x32 maps at K 3, 5 and 7. CONV_BWD must reach 80% of the CONV_FWD rate at K 5 and 7 (outside the default list) |
| perf_conv_wgrad | Rate of CONV_WGRAD for 3, 8 and 24 input channels at K 3 and 5 (outside the default list) |
| perf_fc_step | Cycles of every command of two fully connected steps, the cost of FC_BWD with FP32 output and the wait of FC_FWD blocks under 4N features (outside the default list) |
| checker_sanity | The memory comparison catches a flipped byte and a stray write |
| conv_random | CONV_FWD with every K from 1 to 16 and CONV_BWD with K 1 to 4 on maps up to 64 columns, some with the kernel as large as the padded map, plus 8 random shapes, all checked by dv/numpy/qn_ref.py too |
| conv_random_bwd_wide | CONV_BWD with every K from 5 to 16 |
| conv_layer | Two training steps of a 16-to-16 channel 3x3 layer on 32x32 maps in bands of 8 rows |
| conv_layer_long | The same over eight images |
| conv_fwd_fp32 | Full-map forward pass with FP32 output, also checked by dv/numpy/qn_ref.py |
| outer | OUTER with and without ACC, 1 to 16 images, IN and OUT not multiples of 16, every result also checked by dv/numpy/qn_ref.py |
| conv_bwd_large_k | CONV_BWD with K 5 to 16, including kernels as large as their map, also checked by dv/numpy/qn_ref.py |
| conv_wgrad | CONV_WGRAD on ten directed and six random shapes, with and without ACC, each checked by the model and by dv/numpy/qn_ref.py |
| conv_wgrad_ragged | CONV_WGRAD whose last pass holds more than N slots and not a multiple of N (18 shapes at N = 16, 16 at N = 4, with split and whole-block controls), ACC, COUT off the tile size, row bands, two streamed cases, FP32 guard words around C, PERF_MAC against the products inside the map, the model and dv/numpy/qn_ref.py |
| conv_wgrad_ragged_random | Twelve random CONV_WGRAD shapes, most with a ragged last pass and half of them streamed, under random AXI latencies and stalls, with the same checks (at N = 16 in the long list) |
| malformed | One command per validation rule, discarding inside a step, the pending-fault flag |
| axi_errors | SLVERR and DECERR on loads, stores and ring fetches, HALT_CLEAR, work afterwards |
| hard_reset | rst_n in mid-traffic, doorbell as the first access after reset, one step afterwards |
| soft_reset | CTRL.SOFT_RESET in mid-traffic, drain, RING_TAIL, pending flag, resume |
| ctrl_soft_reset_enable | CTRL.ENABLE written while a soft reset drains behind a convolution is ignored, and after the resume only RING_TAIL to RING_HEAD runs, once |
| ctrl_soft_reset_repeat | The same with a second SOFT_RESET written in the drain |
| speed | Simulation speed and PERF counters on eight full-map forward convolutions |
| fc_fwd | Eight FC_FWD shapes (1 to 16 images, IN and OUT on and off multiples of 16, ACC, BF16 and FP32), also checked by dv/numpy/qn_ref.py |
| fc_bwd | Eight FC_BWD shapes, among them 40 and 20 neurons as chained commands with ACC and FP32 output, also checked by dv/numpy/qn_ref.py |
| mode_switch | Convolutions and FC_BWD back to back, so every switch meets the other mode's work in the array |
| mode_switch_fc | The same stream with FC_FWD in two places |
| step_conv | One training step of the conv layer over two images, CONV_WGRAD with ACC over all bands, COMMIT of kernel and bias, NumPy check of every array result |
| step_fc | Two fully connected layers over two batches, FC_FWD, FC_BWD, OUTER with ACC, COMMIT of both weight matrices, NumPy check |
| corner_nan_last_lane | NaN in the last lane of the last word written by CONV_BWD, OUTER and CONV_WGRAD in a step: skip, masters kept, STEP_SKIPPED latency |
| corner_mode_switch | CONV_FWD, CONV_BWD, FC_FWD, OUTER and FC_BWD (with ACC) back to back without dependences |
| corner_kernel_map | Kernels exactly as large as the padded map for CONV_FWD, CONV_BWD and CONV_WGRAD, and one larger, rejected with KERNEL and no side effect |
| corner_slverr_weight_wb | SLVERR inside a burst of the master store after COMMIT, the pending flag, work and steps afterwards |
| corner_reset_commit | rst_n halfway through a COMMIT of 16384 elements, masters reloaded, a clean step afterwards |
| ctrl_abort_commit | CTRL.ABORT in a COMMIT of 8192 elements as COMMITTING rises and 8 cycles later (step skipped, masters kept) and once the record write has started (step committed, pending flag) |
| corner_commit_table | Every bad commit table entry (non-finite eta, COUNT, ranges) and a COMMIT with a bad table address, masters kept. Legal tables of 1, 2 and 256 entries that end on the last data word or start at word 0 must commit, and a 256-entry table one word past the data region must fail with SPAD_EXTENT |
| corner_loss_scale_limits | Loss-scale exponent down to -126 and up to 127, subnormal gradients and scale factors |
| stream_mixed_a, stream_mixed_b, stream_mixed_c | Random mixed streams of about 250 commands (loads and stores with 2-D and 3-D strides and conversion, every array and vector command, steps with commit tables) on overlapping scratchpad regions, stores and reloads that hit the same memory beats again within a segment, random AXI stalls and latencies, model, scratchpad audit and NumPy checks |
| stream_faults_c, stream_faults_d | The same with malformed commands, non-finite and oversized gradients, bad commit table entries, failed record writes, ring fetch errors between segments, and SLVERR and DECERR on loads and stores outside steps |
| stream_faults_a, stream_faults_b | The same with SLVERR and DECERR inside steps too |
| stream_reset_a, stream_reset_b | Mixed streams, the second with faults, where half of the segments end in a soft reset while a tail of two to eight commands runs |
| stream_memory_a, stream_memory_b | Mixed streams with a third more stores and reloads on recently used beats, the second with transfer errors inside steps and soft resets |
| stream_case_load_error_in_step, stream_case_store_error_in_step | A RELU and a STORE behind a load or store that fails inside a step may run. The step must skip with its cause recorded and the masters unchanged |
| stream_case_fault_in_pending_step | A malformed command inside a step that the pending-fault flag already faulted still discards the commands behind it |
| stream_case_partial_overlap | ADD with C 40 words above A. Every output word is unspecified |
| stream_case_mixed_responses | A load inside a step whose beats meet SLVERR and then DECERR. Either cause may be recorded, and the step must skip with the masters unchanged |
| stream_soak, stream_soak_step_errors | 60 segments of 40 commands, without and with transfer errors inside steps (long list) |
| stream_soak_reset | 60 segments of 40 commands with transfer errors inside steps, soft resets and a third more stores and reloads (long list) |
| commit_norm_seeds | One COMMIT with norm clipping per reciprocal square root seed index, plus subnormal and zero sums, CLIP on both sides of the norm |
| cov_nonfinite_last_lane | A NaN or infinity in the top lane of the output words of every array command and eight vector commands, each in its own step |
| cov_mode_a_to_b | FC_BWD right behind mode A commands of nine shapes, alone and with loads, a store and ADDs beside them |
| cov_outer_acc_tiles | OUTER with ACC over more than four full feature tiles |

Each layer step loads the input band with its halo rows, runs CONV_FWD, BIAS_ADD, RELU,
MSE_GRAD, RELU_BWD and BIAS_GRAD (into alternating FP32 buffers), and stores every result. The
backward pass then loads the stored error back with halos for CONV_BWD, so those loads depend on
stores of two bands. COMMIT updates the biases from a table loaded with FMT RAW. LS_INTERVAL is 1,
so the loss scale grows after each step.

The soft reset test skips the rest of the abandoned stream by writing RING_TAIL and then runs a
fresh stream. The model runs only the commands the engine dispatched (RING_TAIL after the drain)
and does not see BUSY fall during the drain, so the test checks the IDLE cause itself.

The NaN test cannot see the scratchpad write of the last gradient word, so it measures the
STEP_SKIPPED latency from the AW of a one-word STORE of that word. The STORE waits for the write,
so a latency above 16 cycles from its AW is a failure, while a smaller figure is only a lower
bound.

The first APB access after rst_n rises may see PREADY low while the internal reset synchronizer
releases. Only hard_reset accesses the block in that cycle, and it counts the wait cycles.
