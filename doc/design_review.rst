Design review
=============

The architecture was reviewed before any RTL was written. Reviewers who had not worked on it were
given the customer requirements and the plan, worked concrete cases through it (operations that meet
on the same state, full queues, errors and resets in the middle of an operation) and recomputed its
budgets. Each finding below came with a failing case. The plan was changed for every finding, and
the interface specification carries the result. A second reading of the plan added cases 22 to 26.

The last column names the test or run that covers the case today. Top-level tests are in dv/tb
(see its README) and unit testbenches in dv/unit. "Not covered yet" means that no test exercises
the case in the current tree, and the case is listed in the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 34 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A fully connected forward pass leaves four phase partial sums per PE, and the split third
       weight-gradient pass leaves its positions spread over the phases. Nothing added them up.
     - serious
     - The writeback adds the phases as ((a0 + a1) + (a2 + a3)) in a pipelined adder tree, with a
       preload in a0. The order is in the specification.
     - dv/unit/wb (combine order, alone and with transpose), dv/unit/dist (FC_FWD phases and the
       split weight-gradient pass with a writeback model), fc_fwd and conv_wgrad at the top level
   * - 2
     - Mode B produces 16 results every cycle. With one array-side write port and an array that
       never stalls, a lost bank arbitration grew a backlog until results were dropped.
     - serious
     - The distributor reserves writeback room for every mode B vector in flight. The writeback has
       two array-side write ports and the distributor two array-side read ports.
     - dv/unit/dist (column credits, at N = 4 and N = 16), fc_bwd and mode_switch at the top level
   * - 3
     - An FP32-to-BF16 load that starts 32 bytes below a 4 KiB boundary splits into bursts of one
       and three beats in two slots. Half of the first BF16 word was lost.
     - serious
     - The FP32 side of a converting transfer must be 64-byte aligned (cause ALIGN), so every split
       falls between the two beats of one word.
     - malformed, review_cvt_align
   * - 4
     - On a skipped step the interrupt rose before the record and the new exponent were written, so
       the handler read the previous step. An APB write of e could race the hardware decrement.
     - serious
     - STEP_SKIPPED rises early with the step number latched, STEP_DONE rises after the record is
       written and the health registers change in one cycle. Loss-scale writes are held until the
       next STEP_BEGIN.
     - review_skip_latency, review_loss_scale
   * - 5
     - The fetcher asked for 16 commands with 12 free queue entries. Its seventh beat blocked the
       shared read data channel, the load that the oldest command waited for never finished and the
       engine hung.
     - serious
     - Ring fetches are issued only for command queue entries already reserved.
     - review_fetch_room, dv/unit/cmd, fetch room assertion in qn_cmd_fetch_chk
   * - 6
     - A fetch error inside a step only halted the engine. The tail had passed the lost commands and
       COMMIT updated the masters.
     - serious
     - A fetch error faults the step in program order, ERR_INDEX holds the first lost command, the
       tail advances only over OKAY commands and fetching resumes there.
     - axi_errors, dv/unit/cmd
   * - 7
     - A malformed COMMIT left the step open, a bad third table entry was found after two entries
       were written, a finite gradient of 2^64 overflowed the norm, and a zero norm or a NaN η
       turned every master into NaN.
     - serious
     - COMMIT always closes the step and checks the whole table before writing. Gradients with a
       descaled magnitude of 2^56 or more count as overflow. A zero norm gives a clip of 1.
     - review_stale_nan_gradient, review_loss_scale (zero norm), malformed (COMMIT in a faulted step)
   * - 8
     - A master load outside a step got SLVERR and the next step trained on stale masters. A store
       was reported finished before its write response, so COMMIT ran ahead of its error.
     - serious
     - A fault outside a step sets the pending-fault flag, which faults every step until firmware
       clears it. A store finishes at its last write response.
     - axi_errors, review_commit_late_fault, dv/unit/dma (completion at the last B)
   * - 9
     - A NaN in the last lane of the last weight-gradient word reached the interrupt about 1,000
       cycles later, behind nine prefetch loads and a full scoreboard.
     - serious
     - STEP_SKIPPED rises when a flag first sets in a step, because the decision is final from then
       on. The screen reports before the command completes.
     - review_skip_latency, skip_latency, skip_latency_wgrad, corner_nan_last_lane
   * - 10
     - The layout plan counted only PE cells. The N = 4 array and the N = 16 distributor did not fit
       the flow's memory.
     - serious
     - One shadow bank per PE serves drain and preload. The array, distributor and writeback are
       laid out at N = 4, and every other unit stays below 50,000 cells.
     - Not covered yet. No layout of the array has been run.
   * - 11
     - Masters and gradient staging shared the FP32 region, which left room for only 8,192
       parameters.
     - serious
     - The master region holds masters only. Staging buffers and partial sums live in the data
       region.
     - malformed (MASTER_WRITE, SPAD_EXTENT)
   * - 12
     - N = 4 was planned as the fast simulation, but array work takes 16 times the cycles there, and
       the 200-step run had no cycle budget.
     - serious
     - N = 4 is for layout and gate-level checks. The long runs use N = 16, and the simulation
       speed was measured on the first array RTL.
     - speed
   * - 13
     - A block shorter than the 64-entry shadow chain broke back-to-back blocks.
     - minor
     - A block end waits for the chain credit. A stalled writeback stops the chain but not the
       adders.
     - dv/unit/array, dv/unit/dist
   * - 14
     - A mid-step write of e made the unscale differ from the loss-gradient scale. Lowering the
       growth interval below the counter stopped growth.
     - minor
     - e is latched at STEP_BEGIN, and growth compares with "reaches or passes".
     - review_loss_scale
   * - 15
     - Resetting the engine alone can cut an AW short of its W beats and leave stale R beats.
     - minor
     - rst_n is reset together with the interconnect. Soft reset drains every AXI transaction and
       lets a running COMMIT finish.
     - soft_reset, review_soft_reset_queue
   * - 16
     - A store could overtake an older load's outstanding read of the same address.
     - minor
     - The DMA holds a burst that overlaps an unfinished burst of the other direction.
     - dv/unit/dma (interlock in both directions), random landing order of the AXI memory in every top-level test
   * - 17
     - The sigmoid derivative formed from a stored BF16 output misses 2e-6.
     - minor
     - The derivative recomputes s from the stored pre-activation in FP32.
     - dv/unit/vec (accuracy sweep), dv/model self-check
   * - 18
     - One FP32 norm sum through a four-stage adder takes four cycles per element.
     - minor
     - Four interleaved partial sums, combined in a fixed order.
     - conv_layer (H_NORM bit-exact)
   * - 19
     - Within one command a preload could read a word the same command had not written back yet.
     - minor
     - The distributor never preloads a word before the writeback has written it.
     - Not covered yet. No command preloads its own output.
   * - 20
     - The utilization estimate ignored padding taps, port limits and the commit cost.
     - minor
     - Utilization counts active MACs only, and the estimate is 85 to 90%.
     - speed (PERF_MAC against the count of non-padding products)
   * - 21
     - Five double-buffered 32×32×16 maps barely fit the data region.
     - minor
     - Steps run in row bands of 8 rows with halos, and commands mark padded band edges.
     - conv_layer (bands of 8 rows with halos)
   * - 22
     - A prefetch fault arrives while COMMIT is writing masters. Continuing reports a skip with
       changed weights, stopping leaves the masters half updated.
     - serious
     - The skip decision is taken once, after pass 1 and before the first master write. Later
       faults set the pending-fault flag for the next step.
     - review_commit_late_fault
   * - 23
     - A NaN gradient written in an earlier, skipped step, or loaded before STEP_BEGIN, is read by
       COMMIT although no screened write saw it.
     - serious
     - Pass 1 screens every gradient it reads for non-finite values and the 2^56 limit and skips
       before pass 2.
     - review_stale_nan_gradient
   * - 24
     - A second STEP_BEGIN clears the flags of a faulted step, and a COMMIT outside a step commits
       on stale clear flags.
     - serious
     - STEP_BEGIN inside a step and COMMIT outside a step are malformed, judged in program order.
       The first faults the open step, the second never writes masters.
     - review_step_order, malformed
   * - 25
     - Soft reset with commands queued either replays old commands or loses them, and can forget a
       failed master load.
     - serious
     - Soft reset clears ENABLE, drops undispatched commands, sets RING_TAIL to the first dropped
       command and keeps e and the pending-fault flag, which it sets when a step was open.
     - review_soft_reset_queue, soft_reset
   * - 26
     - Screening every scratchpad word as BF16 flags argmax masks and commit tables, so a healthy
       step is skipped again and again.
     - serious
     - Every scratchpad write carries a format (BF16, FP32 or RAW) from its command, numeric words
       are screened in their own format and RAW words are not screened.
     - review_raw_not_screened
