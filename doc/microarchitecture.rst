Quadrant-NPU microarchitecture
==============================

This document describes how the units inside qn_top talk to each other. Several ideas come from the
paper "On-chip learning CNN hardware accelerator based on the BP algorithm": the PE array with a
multiply-accumulate mode and a split adder-tree mode (section 2.1), 2-D convolution as 1-D row
convolutions (section 1.2.1), the Toeplitz unrolling of the weight gradient (sections 1.2.2 and
2.4.2), the update as two commands (section 2.4.1) and the Horner-form sigmoid (section 2.5). What is visible at the
block's ports and registers is in the interface specification (doc/interface.rst), which decides
whenever the two documents seem to disagree. Widths and constants named here are localparams in
rtl/include.

Unit map
--------

.. code-block:: text

                APB ──► qn_regs ◄──────────── status, health, errors, counters
                           │ ring pointers, loss scale, clip, control
                           ▼
   AXI4 ◄──► qn_dma ◄── qn_cmd ──┬─ array queue ──► qn_dist ──► qn_array ──► qn_wb ──► spad
               ▲  ▲              ├─ vector queue ─► qn_vseq ──► qn_vec ────► qn_wb
               │  └─ ring fetch  └─ update queue ─► qn_upd ─────────────────► qn_wb
               ▼
             qn_spad (16 banks, 6 read ports, 4 write ports)

Every unit has its own clock enable free pipeline. The array never stalls. Everything else uses
valid/ready handshakes, where a transfer happens in a cycle with both valid and ready high, valid
never depends combinationally on ready, and valid and the payload stay stable until accepted.

Clocks and resets
-----------------

There is one clock. qn_top has a reset controller (qn_rst_ctrl) that produces ``unit_rst_n``, the
asynchronous reset of every unit except qn_regs and the persistent state of qn_upd. ``unit_rst_n``
is asserted while ``rst_n`` is low and for four cycles after a soft reset has drained, and it is
released through qn_rst_sync. The persistent state of qn_upd (loss-scale exponent, clean counter,
step counter, pending-fault flag) and all of qn_regs use ``core_rst_n``, which follows ``rst_n``
alone through its own qn_rst_sync.

Shared modules
--------------

These live in rtl/common. Arithmetic modules are plain pipelines with an enable and no reset.

.. list-table::
   :header-rows: 1

   * - Module
     - Ports
     - Behaviour
   * - qn_fifo #(WIDTH, DEPTH)
     - clk, rst_n, push_valid, push_ready, push_data, pop_valid, pop_ready, pop_data, count
     - Show-ahead FIFO. DEPTH need not be a power of two. count has $clog2(DEPTH+1) bits.
   * - qn_fifo_rf #(WIDTH, DEPTH)
     - clk, rst_n, push_valid, push_ready, push_data, pop_valid, pop_ready, out_data, count
     - FIFO in 64-bit slices of qn_ram_rf. The head is read on the pop, so out_data shows the popped
       word one cycle later and holds it until the next pop. It replaces a show-ahead FIFO and the
       register that its head was loaded into.
   * - qn_fifo_ptr #(DEPTH)
     - clk, rst_n, push_valid, push_ready, push_fire, pop_ready, pop_valid, pop_fire, wr_ptr,
       rd_ptr, count
     - Write and read pointers and the word count that qn_fifo and qn_fifo_rf share. The pointers
       wrap at DEPTH - 1, and push_fire and pop_fire are the accepted push and pop.
   * - qn_rr_arb #(N)
     - clk, rst_n, req[N], advance, grant[N]
     - grant is one-hot and combinational from req. The highest priority moves to the requester after
       the granted one when advance is high.
   * - qn_rst_sync
     - clk, rst_n_in, rst_n_out
     - Asserts asynchronously, releases after two clock edges.
   * - qn_ram_sp #(AW, DW)
     - clk, ce, we, addr, wdata, rdata
     - Single port, one cycle read latency, no write mask. With QN_ASAP7_MACROS defined and
       AW = 8 it instantiates fakeram7_256x256 for DW = 256 and DW/32 columns of fakeram7_256x32
       (rounded up) for a narrower word, otherwise its own simulation model.
   * - qn_ram_rf #(AW, DW)
     - clk, we, waddr, wdata, re, raddr, rdata
     - One write and one read port, one cycle read latency, read data held while re is low. With
       QN_ASAP7_MACROS defined, AW up to 7 and DW up to 64 it instantiates fakeregfile_64x64 or
       fakeregfile_128x64. A word must not be read in the cycle it is written.
   * - qn_bf16_mul
     - clk, en, in_a[15:0], in_b[15:0], out_product[31:0]
     - BF16 times BF16 into FP32, QN_BMUL_LAT cycles.
   * - qn_fp_add
     - clk, en, in_a[31:0], in_b[31:0], out_sum[31:0]
     - FP32 add, QN_FADD_LAT cycles.
   * - qn_fp_mul
     - clk, en, in_a[31:0], in_b[31:0], out_product[31:0]
     - FP32 multiply, QN_FMUL_LAT cycles (five): unpack, two 24×12 partial products, their sum,
       normalize, round.
   * - qn_fp_unpack #(MANT_W)
     - in_value, out_sign, out_nan, out_inf, out_zero, out_sig, out_exp[9:0]
     - Combinational operand unpack of both multipliers. A subnormal significand is shifted up to
       its leading one and out_exp goes below 1 by the same amount.
   * - qn_f32_to_bf16
     - in_value[31:0], out_value[15:0]
     - Combinational round to nearest even, overflow to infinity, canonical NaN.

An enabled pipeline stage advances when ``en`` is high. All arithmetic follows the numerics section
of the interface specification.

Storage
-------

Any array of more than 4,096 bits is either a macro behind qn_ram_sp or qn_ram_rf, or is written as
registers because many of its words are read in the same cycle. The flow stops synthesis when it
finds an inferred memory of more than 4,096 bits (SYNTH_MEMORY_MAX_BITS in syn/config.mk), so a RAM
that we meant for a macro and that fell back to the simulation model is caught there. syn/config.mk
also lists the macros of each unit, and the flow and ``make synth-timing`` both read them from it.

.. list-table:: Storage in macros
   :header-rows: 1

   * - Storage
     - Module
     - Words × bits
     - Macros
   * - Scratchpad banks
     - qn_spad_bank
     - 2 × 256 × 256 per bank
     - fakeram7_256x256, two per bank
   * - Kernel transposer RAM
     - qn_dist_ktrans
     - 2 × 256 × 16N
     - fakeram7_256x256 per bank at N = 16, two fakeram7_256x32 per bank at N = 4
   * - Landing FIFO
     - qn_dma_rd
     - 16 × 278
     - five fakeregfile_64x64 (qn_fifo_rf)
   * - Output FIFO
     - qn_vec_out
     - 20 × 276
     - five fakeregfile_64x64 (qn_fifo_rf)

The two FIFOs read the head word on the pop, and the register file output is the register that the
head used to be loaded into (the scratchpad write port of the DMA and the write-back port of the
vector unit). Their timing from pop to data is unchanged.

The stores of the next table are read or written many words at a time, and a RAM would need a port
for each of those words. Each word or lane is a register of its own inside a generate loop, so
Yosys never infers a memory for it. A reader selects only among the words it can reach. A slot lane
of qn_dist_fc_slot, for example, reads word i of one of its two banks, so it picks one of two words
and then one of 16 lanes. When the same read is written as a part-select of the whole buffer at a
computed word number, Yosys builds a shifter across all 8,192 bits for every lane. The 48 such
shifters in qn_dist_fc_slot kept qn_dist from finishing synthesis. With the narrow selects,
``make synth UNIT=qn_dist ARRAY_DIM=16`` gives 586,864 cells and 88,851 µm² (two
fakeram7_256x256 included) with a setup slack of +305 ps after buffering. Yosys took 35 minutes
(21 minutes of CPU time) and at most 2.0 GB on the shared machine. At N = 4 the same run gives
201,971 cells and 29,822 µm² (four fakeram7_256x32) with +301 ps, in 8 minutes and 0.7 GB.

Note that the flow keeps no submodule of qn_dist as a module of its own. Every one of them has
parameters, and the keep size test of the hierarchical flow skips such modules, so ABC maps the
whole unit in one run.

The areas of the distributor stores come from the flow's own synthesis steps run on each module
alone at N = 16 (``abc`` with the flow's speed script at 1,876 ps and the ASAP7 RVT slow-corner
libraries). The command queue figure comes from an earlier run with ``synth -flatten``,
``dfflibmap`` and a plain ``abc``. Every area includes the module's control logic and output
registers.

.. list-table:: Storage in flops
   :header-rows: 1

   * - Storage
     - Module
     - Bits at N = 16 (N = 4)
     - Reason
     - Area at N = 16
   * - Feed stream words, current and next
     - qn_dist_wgrad_stream (u_feed_stream)
     - 65 × 2 × 256 = 33,280 (8,704)
     - Every stream shifts its current word each step, and all next words move in one step.
     - 21,752 µm²
   * - Error stream words, current and next
     - qn_dist_wgrad_stream (u_error_stream)
     - 16 × 2 × 256 = 8,192 (2,048)
     - As the feed streams.
     - 5,357 µm²
   * - Preload transposer buffer
     - qn_dist_wgrad_pre
     - 64 × 256 = 16,384 (4,096)
     - A preload vector takes one 32-bit lane from each of N words. Column c reads one of the four
       words c, N + c, 2N + c and 3N + c.
     - 12,566 µm²
   * - FC row, column and preload buffers
     - qn_dist_fc_slot
     - 3 × 32 × 256 = 24,576 (6,144)
     - A slot takes one lane from each of N words of a buffer. Slot lane i reads word i or N + i,
       and preload lane i reads word 2i or 2i + 1.
     - 19,122 µm²
   * - Row staging entries
     - qn_dist_rows
     - 12 × 512 = 6,144 (3,840)
     - Both returned words of a cycle are written lane by lane, into different entries.
     - 6,946 µm²
   * - Command queue
     - qn_cmd_queue
     - 32 × 146 = 4,672 (4,672)
     - Two commands can be pushed in one cycle. The words are written by a loop over the entries,
       which Yosys turns into registers.
     - 3,191 µm²
   * - Mode B tile slots
     - qn_wb_b
     - 32 × 512 = 16,384 (8,192 with the upper slots)
     - The drain reads one lane from up to 16 slots in a cycle. For N < 16 a second set of slots
       holds T2 of a four-group column until T3 arrives.
     - 16,399 µm²

Each tile slot of qn_wb_b compares its own index with the slot of each writer, and the reads are
AND-OR multiplexers over the slots. We tried one flat vector with variable part-selects first. It
simulated correctly, but Yosys expanded the selects into shift logic that made the m13 miter take
13 minutes to elaborate, so the decoding is written out per slot.

The sigmoid coefficients are constants and synthesize to logic. qn_vec_sigmoid looks each power up
in a 32-word table of its own, because Yosys turns a constant table into a ROM cell, and the flow
counts a ROM of the whole 224-bit row (5,760 bits after constant columns are removed) against the
memory limit.

Scratchpad (qn_spad)
--------------------

The scratchpad has QN_SPRD_PORTS read ports and QN_SPWR_PORTS write ports, numbered by the
QN_SPRD_* and QN_SPWR_* localparams. Port buses are flat vectors indexed by port number.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - rd_req, rd_addr, rd_gnt
     - 1, 13, 1 per read port
     - Request held until rd_gnt. rd_gnt is combinational from the requests.
   * - rd_valid, rd_data
     - 1, 256 per read port
     - Read data, exactly QN_SPAD_RD_LAT cycles after the rd_gnt cycle.
   * - wr_req, wr_addr, wr_data, wr_gnt
     - 1, 13, 256, 1 per write port
     - Write request held until wr_gnt. The write is done when granted.

The bank of word address a is ``a[3:0] ^ a[7:4] ^ a[11:8] ^ {3'b000, a[12]}`` and the row inside
the bank is ``a[12:4]``. Row bit 8 selects one of the bank's two 256-word macros. Each bank grants
one request a cycle, round-robin over every port that requests it. A read granted in a cycle after a
write's grant cycle returns the written data. Requesters must drive rd_req, rd_addr, wr_req, wr_addr
and wr_data from registers.

PE array (qn_array, qn_pe)
--------------------------

The array is N×N PEs (parameter N, 16 or 4). The distributor drives one operand vector a cycle from
registers. Operands pass two registered fan-out levels (QN_FANOUT_LAT), the BF16 multiplier
(QN_BMUL_LAT) and the FP32 adder (QN_FADD_LAT).

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - dist_arr_valid
     - 1
     - An operation occupies this slot. Without it the slot is idle.
   * - dist_arr_mode
     - 1
     - 0 mode A (multiply-accumulate), 1 mode B (column adder trees).
   * - dist_arr_last
     - 1
     - Last operation of the block for this slot's phase.
   * - dist_arr_row_data, dist_arr_row_act
     - N×16, N
     - Row lanes, one BF16 value per PE row, and their active bits.
   * - dist_arr_col_data, dist_arr_col_act
     - N×16, N
     - Column lanes, one BF16 value per PE column, and their active bits.
   * - dist_arr_stat_load, dist_arr_stat_row
     - 1, log2 N
     - Load the column lanes into the stationary registers of one PE row.
   * - dist_arr_pre_valid, dist_arr_pre_data, dist_arr_pre_full, arr_dist_pre_ready
     - 1, N×32, N, 1
     - Preload vector for the top of the shadow chains. pre_full marks lanes that carry a value.
   * - arr_dist_chain_credit
     - 1
     - One-cycle pulse when the chains have sent every result of a block and hold 4N preloads.
   * - arr_wb_valid, arr_wb_data, arr_wb_full, wb_arr_ready
     - 1, N×32, N, 1
     - Drained results, one value per column. A lane whose accumulator received no value has
       arr_wb_full low and its data is +0.
   * - arr_wb_b_valid, arr_wb_b_data
     - 1, N×32
     - Mode B column results. There is no ready because the distributor reserves room first.

Phases are implicit. Slot t belongs to phase t mod 4, counted from reset, and the distributor keeps
that rotation by issuing idle slots where it has nothing to send. Each PE circulates four
accumulators through its adder. In a mode A slot with both lanes active the PE adds the product into
the accumulator of the slot's phase. When one lane is inactive, or the slot is idle, the
accumulator passes unchanged (it is not added to +0). An accumulator that is empty (no value since
its last swap and no preload) takes the product itself as its first value.

When a slot with dist_arr_last reaches the end of the adder, the phase's accumulator swaps with the
PE's shadow register of that phase. The four swaps of a block end happen in four consecutive slots
(phases 0 to 3, in any starting phase order the rotation gives), and the distributor issues the last
slot of every phase in those four slots even where the lanes are inactive.

The shadow registers of a column form one chain of 4N entries in the order (row 0, phase 0),
(row 0, phase 1), ..., (row N-1, phase 3). After a swap group the chain holds 4N results, which
leave at the bottom in the order (row N-1, phase 3), (row N-1, phase 2), ..., (row 0, phase 0). Each
shift takes one preload vector at the top, and a chain that holds results shifts only when the
writeback is ready. The preload vector that enters k-th lands at the position of the k-th result, so
preloads are sent in the same (row, phase) order as results leave. After 4N shifts the chain pulses
arr_dist_chain_credit. Preloads in the chain enter the accumulators at the next swap, so they are
the starting values of the block after the one that is accumulating while they shift in.

The distributor keeps one chain credit, set at reset (the chains come out of reset holding empty
entries and no results). It spends the credit on the first last-slot of a block and may not issue
another block end before the credit returns. Without a preload it sends empty preload vectors
(pre_full low). The credit pulses after the 4N-th shift once the writeback has taken the block's
last result. The chains drain into a four-entry output FIFO, so arr_wb_valid and the shift enable
come from registers and nothing in the array depends combinationally on wb_arr_ready. The array
raises arr_dist_pre_ready only while a block drains, so a preload may be presented early.

Phase 0 is the first slot after reset is released. The array takes dist_arr_mode from every slot,
idle ones included, and a slot with dist_arr_last swaps in mode A even when dist_arr_valid is low.
An idle operand enters the adder as −0, which leaves every value bit-identical, so no separate
bypass is needed.

In mode B (fully connected backward data) each PE multiplies its stationary value by its row lane.
In each column, 15 adders form a binary tree over the 16 products and the adder in the last row adds
the tree output to the accumulator of the slot's phase. Row r of a column sits at tree level
ctz(r + 1) + 1, so for N = 16 the root is row 7 and row 15 adds the partial sum, which gives exactly
((p0 + p1) + (p2 + p3)) + ... over rows 0 to 15. A mode B slot with dist_arr_last sends the phase's
sum out on arr_wb_b_* 9 + 4·log2 N cycles later (25 for N = 16) and empties the accumulator. A
stationary load takes effect from the next slot.

The distributor switches mode only when no accumulation of the old mode is in any adder and the
chains are idle. From A to B the chain credit must be back and every accumulator empty. From B to A
the first mode A slot comes at least 4·log2 N + 1 cycles after the last mode B slot with valid or
last, and every phase's mode B accumulation ends with a last slot.

Distributor (qn_dist) and writeback descriptors
-----------------------------------------------

qn_dist takes array commands (convolution, fully connected, outer product) in order from the command
processor and generates the slots above, reading the scratchpad through read ports DIST_A0 and
DIST_A1. For every swap group it pushes one descriptor to the writeback, in swap order.

Each command goes to one of three sequencers. qn_dist accepts the command, keeps the slot phase and
the chain credit that all three share, and merges their outputs.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - qn_dist
     - Command accept, slot phase, chain credit, output merge.
   * - qn_dist_read
     - Request merge of DIST_A0 and DIST_A1 and the grant record that steers the returns.
   * - qn_dist_conv_path
     - CONV_FWD, CONV_BWD and OUTER: loop generator (qn_dist_conv), row fetch (qn_dist_rows),
       kernel transposer (qn_dist_ktrans), preload stream (qn_dist_pre), kernel queue and slot issue
       (qn_dist_issue).
   * - qn_dist_wgrad
     - CONV_WGRAD: block walker (qn_dist_wgrad_walk), fetchers, feed streams, preload transposer and
       slot issue.
   * - qn_dist_fc_path
     - FC_FWD and FC_BWD: read side (qn_dist_fc) and slot side (qn_dist_fc_slot).
   * - qn_dist_preload
     - Preload feed of the shadow chains, used by the slot stage of every sequencer.

A read port serves one sequencer at a time, so qn_dist_read merges the requests by OR. At every
grant it records which sequencer owns the read, and the record moves along a shift register as
long as the scratchpad read latency (4 cycles). The valid that returns on a port is passed only to
the sequencer named in the last stage. Beside the owner, the record carries the read tags of all
three sequencers, and each takes its tag back with the returned word. The tags are:

.. list-table::
   :header-rows: 1

   * - Sequencer
     - Tag fields
   * - Convolution (qn_dist_rows)
     - Kind (preload, row, kernel or transposer word), staging buffer, phase, word, last word,
       transposer row
   * - Weight-gradient
     - Kind, flags and index
   * - Fully connected
     - Destination and buffer index

The tag fields load every cycle and are not gated by the grant, which keeps them off the grant
path. A sequencer reads its field only on a return that the owner record gives it. The width of
the convolution tag follows from the number of staging buffers (CONV_STAGES), so both are kept in
qn_dist_conv_rec.vh and qn_dist passes the width down as a parameter. The weight-gradient
sequencer also enters its empty-word markers in the record, without a grant, so that they leave
in item order with its reads. A marker must never meet a grant of another sequencer on the same
port, and the bound checker asserts this. The record also tells qn_dist which sequencer still has
reads in flight, which is what holds back the first read of the next command.

CONV_BWD needs the kernel rotated and channel-transposed, so its row lanes come from a transposer
(qn_dist_ktrans). For every (ky, kx) it reads the N forward kernel words of the input-channel tile
into a register tile, then writes the columns it needs into a RAM bank, one word of N lanes per
output channel, at the rotated tap position. A serve engine reads the bank in the reduction order
(co, ky, kx) into the kernel queue, one word per quad.

The register tile has two buffers. The reads of the next (ky, kx) start as soon as those of the
current one are issued and the other buffer has been drained, so the read latency is hidden.
Returns come back in order on each port, and each port counts its rows of a tap to know which
buffer a word goes to.

The kernel moves in units of 16, 8, 4, 2 or 1 output channels, the largest unit whose words fit a
bank of 256 words (16 channels up to K = 4, 8 at K = 5 and 4 from K = 6 to 8). When the whole
output-channel range fits one bank (K ≤ 2, or COUT ≤ 16 with K ≤ 4) it is loaded once per
input-channel tile and served to every block of that tile. Otherwise every unit is loaded again
for each block. The two banks alternate between units, so the next unit is loaded while the
current one is served, and a drain write never meets a serve read in the same bank. A unit of u
channels costs N·K² scratchpad reads and is served in 4·u·K² cycles. At N = 16 the reads therefore
use a quarter of the two read ports at K = 5 and half of them at K = 7. From K = 9 on the unit
drops to two channels or one, the reads can no longer keep up and the rate falls with the kernel
size.

A load of eight or more channels a unit needs at most half a read a cycle. While the serve is busy
such a load takes one port a cycle, in turn, and leaves the other to the row fetch. Otherwise the
load of the next unit of a 3×3 layer with 32 output channels would hold both ports at the start of
every block and delay the rows, which costs about a point of utilization when the scratchpad
stalls.

.. list-table::
   :header-rows: 1

   * - Storage
     - Size at N = 16
     - Implementation
   * - Register tile, two buffers of N words
     - 2 × 16 × 256 bits (8 kbit)
     - Flops, written as one register per row and buffer, because a drain reads one lane of every
       row in the same cycle.
   * - Banks 0 and 1
     - 2 × 256 × 256 bits (128 kbit)
     - Two qn_ram_sp instances, each mapped to fakeram7_256x256. One 256-word RAM used as a ring
       could not hold the next unit of a 7×7 kernel beside the current one (2 × 196 words).

A 7×7 layer of 16 output channels at N = 16 gives an example. A unit is four channels, 196 words.
Each of its 49 taps takes 16 reads on two ports, so without stalls the unit is loaded in about 400
cycles, while the serve of the unit before takes 784 cycles.

.. list-table::
   :header-rows: 1

   * - Descriptor field
     - Width
     - Meaning
   * - base
     - 13
     - Word address of the result of (row 0, phase 0).
   * - row_stride, phase_stride
     - 13, 13
     - Address step per PE row and per phase.
   * - fp32
     - 1
     - FP32 results take two words per drained vector, at address and address + 1, holding columns
       0 to 7 and 8 to 15. BF16 results take one word.
   * - words
     - 2
     - FP32 only, the number of words written per vector (1 or 2).
   * - rows, phases, cols
     - 5, 3, 5
     - Rows and phases at or past these counts are not written. Columns at or past cols are written
       as +0. With transpose the roles of rows and columns swap: columns at or past cols are not
       written and rows at or past rows are written as +0. A transposed group without combine
       applies cols to its last phase only, and the phases before it write all N columns.
   * - lane_tile, complete
     - 2, 1
     - The block's place in its output words, in units of N lanes, and whether the block is the
       last one that contributes to them. The lanes are columns, or rows with transpose. For
       N = 16 they are always 0 and 1.
   * - combine
     - 1
     - The four phases of a row are added as ((a0 + a1) + (a2 + a3)) and give one result per row, at
       base + row × row_stride. The phase term of the address is left out.
   * - transpose
     - 1
     - Results are written as an N×N tile per phase, word c holding column c of every row in lane
       row, at base + c × row_stride + phase × phase_stride. With combine there is one tile, at
       base + c × row_stride.
   * - discard
     - 1
     - Nothing is written (a swap group that only loads preloads).
   * - grad
     - 1
     - The words are gradients and are screened for overflow.
   * - last, tag
     - 1, 3
     - Last swap group of the command, and the command's scoreboard tag.

qn_dist also reports to qn_regs the number of active MAC operations of each slot
(``dist_regs_macs``, popcount of active rows times popcount of active columns, 9 bits for N = 16)
and ``dist_regs_busy`` for every cycle in which it has a command.

Weight-gradient sequencer (qn_dist_wgrad)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CONV_WGRAD has its own sequencer beside the convolution path, and qn_dist merges the outputs of the
two by their valid bits. A PE row holds one output channel of a 16-channel output-channel tile (at
N = 4 a row tile of four of them). The 4N slots s = (ci·K + ky)·K + kx of a pass sit on the columns
and phases, slot pass_base + p·N + c in column c of phase p. In a full pass, or a last pass of more
than N slots, one output position q goes through the array per quad, all four phases taking the
error of the same position. A last pass of at most N slots uses only the columns, and position q
goes in the slot of phase q mod 4, so each slot then advances one position per cycle. The block
walker (qn_dist_wgrad_walk) takes the blocks in the order output-channel tile, pass, row tile, so
the row tiles that share a gradient word are consecutive. Every block ends with a quad of last
slots that has no active lane. For a 16-channel 3×3 layer at N = 16 that gives blocks of 64, 64
and 16 slots, the last one split.

The walker hands each block to the four consumers as one record, whose fields are named in
qn_dist_wgrad_rec.vh. Each consumer takes it from its own queue (two entries for the input and
error fetchers, four for the preload transposer and the slot issue).

.. list-table::
   :header-rows: 1

   * - Record field
     - Width
     - Meaning
   * - WG_FEED_MASK
     - 4N
     - Slots that hold the last kx tap of a (ci, ky) group and take a new input value
   * - WG_TAIL, WG_TAIL_OFFSET
     - 1, 4
     - The last group runs past the pass, and which of the registers past slot 4N − 1 takes its value
   * - WG_SLOTS
     - 7
     - Slots of the pass
   * - WG_SPLIT
     - 1
     - Last pass of at most N slots, one position per slot
   * - WG_ROWS
     - 5
     - Output channels of the row tile, 0 for a zero block
   * - WG_DISCARD, WG_ARM
     - 1, 1
     - Discard swap group of ACC, and the first of them, which arms the preload stream
   * - WG_LAST, WG_COMPLETE
     - 1, 1
     - Last block of the command, and the descriptor complete bit
   * - WG_GRAD_BASE, WG_ROW_TILE
     - AW, 2
     - Gradient address of the pass (C + 2·(tile·S + pass_base)) and the row tile
   * - WG_KX_FIRST, WG_KY_FIRST, WG_IY_FIRST, WG_INPUT_ROW
     - 4, 4, 8, AW
     - The kx and ky taps, input row (iy) and its address for the first group of the pass
   * - WG_ERROR_BASE
     - AW
     - Address of the first error row of the row tile
   * - WG_STREAM_LAST
     - 1
     - Last block of the command with positions, whose final word steps do not wait for a next word

The column lanes come from a chain of slot registers (the skewed window). Every position shifts
the chain by one. A register holding the last kx tap of a (ci, ky) group takes the next value of
that group's input row, and every other register takes the value of its neighbour, which is the
same row one column further on. A group that the end of the pass cuts short continues into up to
K − 1 registers past the pass, which are never issued. Each output row needs K shifts before its
first position (the window fill). The fill costs one idle quad per output row in a full pass for
K up to 5, and about K cycles per row in the split pass. A tap that falls on padding or past the
edge of the map gives an inactive column lane, never a +0 operand.

The input rows are read into a feed stream at the register of each group's last kx tap. A stream
holds the word in use and the next word, and the fetcher reads one iteration ahead, meaning one
word of the row of every group in the pass. A group row outside the map gets an empty word without
a read. Each group reads its own row, so an input row is read once per kernel row that uses it.
The error rows come the same way, one stream per PE row, each word serving 16 positions in turn.
This is the transpose buffer of the error map. Input rows use read port DIST_A0, and error rows and
preload words share DIST_A1 in alternation. The feed streams are the largest part of the sequencer,
two words for each of 4N + 1 streams (about 33 kbit at N = 16).

With ACC the sequencer first issues two discard swap groups, as an accumulating outer product
does, and the first of them arms the preload stream. The preload transposer reads the gradient
words of a block into a buffer of 4N words, first the words of channels 8 to 15 and then those of
channels 0 to 7, and sends the vectors in chain order. At N = 4 the row tile lies inside one of
the two halves, so one fill serves the block. Only phase 0 of a split block gets preloads. Every
gradient word belongs to exactly one (output-channel tile, slot), and within a command no block
reads a word that an earlier block writes, so a preload never overtakes a write of the same command.

.. list-table::
   :header-rows: 1

   * - Descriptor field
     - CONV_WGRAD value
   * - base
     - C + 2·(tile·S + pass_base), with S = CIN·K² and tile the output-channel tile. At N = 4 row
       tiles 2 and 3 (channels 8 to 15) add 1.
   * - row_stride, phase_stride
     - 2 and 2N (the address step per column and per phase)
   * - fp32, transpose, grad
     - 1, 1, 1
   * - words
     - 2 at N = 16, 1 at N = 4
   * - rows
     - Output channels of the row tile that exist, at most N
   * - phases, cols
     - Phases holding slots and the columns of the last of them (cols_last in
       qn_dist_wgrad_issue). A split block has combine set, phases 4 and cols equal to its slots.
   * - lane_tile, complete
     - 0 and 1 at N = 16. At N = 4 the row tile mod 2, and complete on odd row tiles and on the
       last row tile of the output-channel tile.

At N = 4 an output-channel tile of at most eight channels never reaches its second word, so each
of its passes ends with a zero block. It has no rows and no positions, only the quad of last slots,
and its descriptor (lane_tile 0, complete, rows 0) writes the second words as +0.

A last pass of more than N slots that are not a multiple of N (a ragged pass) goes as one block, in
the sequential order of a full pass. Its whole phases take N columns each and its last phase takes
the rest. The descriptor gives the columns of that last phase, and the writeback writes every
column of the phases before it. For example 27 slots at N = 16 fill phase 0 and columns 0 to 10 of
phase 1, with phases 2 and cols 11. The 16-channel 3×3 layer has no ragged pass at N = 16 or N = 4.

Rate of ragged passes
^^^^^^^^^^^^^^^^^^^^^

A slot in sequential order owns one of the four phase accumulators of its PE, so it takes one term
per quad. Every block that is not split therefore sweeps the map at one position per quad, however
many of its phases hold slots. On a 32×32 map with one fill quad per output row that is
32 · 33 · 4 = 4,224 cycles per block. A split block goes one position per cycle and costs about
1,800 cycles on the same map at K = 3.

Every pass is one block per row tile, so it costs at most one sweep. A ragged pass pays the full
sweep for fewer than 4N slots, and its rate is close to its share of the 4N slots. With 3 input
channels at K = 3 the 27 slots run at 0.388, while at K = 5 the 75 slots are a full pass of 64 and a
split pass of 11 and run at 0.735. With 2 input channels the 18 slots take the same sweep as 27.
The 24-channel layer ends with a ragged pass of 24 slots at K = 3 and at K = 5, after three and nine
full passes. Before the writeback applied cols to the last phase alone, a ragged pass went as
two blocks (its whole phases, then the rest) and took two sweeps, which held 3 input channels at
K = 3 to 0.195.

The table gives the distributor testbench figures at N = 16 without stalls (``make unit-dist-16``),
for 16 output channels on 32×32 maps with padding (K − 1)/2 on every edge. The rate is active MACs
over N² times the busy cycles.

.. list-table::
   :header-rows: 1

   * - CIN
     - K
     - Slots
     - Blocks (slots)
     - Busy cycles
     - Rate
   * - 1
     - 3
     - 9
     - 9 split
     - 1,822
     - 0.303
   * - 2
     - 3
     - 18
     - 18
     - 4,265
     - 0.259
   * - 3
     - 3
     - 27
     - 27
     - 4,266
     - 0.388
   * - 8
     - 3
     - 72
     - 64, 8 split
     - 6,063
     - 0.729
   * - 24
     - 3
     - 216
     - 64, 64, 64, 24
     - 16,972
     - 0.781
   * - 3
     - 5
     - 75
     - 64, 11 split
     - 6,054
     - 0.735
   * - 8
     - 5
     - 200
     - 64, 64, 64, 8 split
     - 14,515
     - 0.817
   * - 24
     - 5
     - 600
     - 9 × 64, 24
     - 42,361
     - 0.840

The unit testbench prints these rates. It holds these shapes, and six smaller ones with a ragged
pass at N = 16 or N = 4, to one sweep a pass. Without stalls and for K up to 5 the busy cycles must
not exceed P · T · (4 · OH · (OW + 1) + 16) + 200, with P passes, T row tiles summed over the
output-channel tiles and an OH × OW output map. The top-level perf_conv_wgrad test sees the same
busy cycles to within a few, with the memory latency on top in PERF_CYC. For 3 input channels at
N = 16 it takes 4,655 cycles at K = 3 against 6,389 at K = 5.

Fully connected sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~

FC_FWD and FC_BWD run in their own sequencer, qn_dist_fc_path, which holds a read side
(qn_dist_fc) and a slot side (qn_dist_fc_slot) joined by a two-entry queue of step records. Both
passes put output neuron o on PE row o mod N and image n on PE column n mod N, and they read the
weights in the same way. For each word of 16 input features we read one weight word per active
row on port DIST_A0 into one of two buffer banks, and the row lanes then serialize it, one feature
a slot. A bank is refilled while the other one is being sent.

In FC_FWD the column lanes serialize the activation words of the 16 images in the same way (port
DIST_A1). Features go out in quads that start at a phase-0 slot, so feature i always lands in phase
i mod 4, and the quad that holds the last feature of a block carries the four last slots. A block
covers one tile of N neurons and N images over every input feature. Its descriptor sets combine and
transpose, so the writeback adds the four phases as ((a0 + a1) + (a2 + a3)) and writes image-major
words at base + column × row_stride, where row_stride is the output row length of an image. With
ACC, two discard groups first move the FP32 values at C into the accumulators as phase 0 preloads,
so a0 starts from them. Preloads run two blocks ahead, as for OUTER, and come from a second read
stream on DIST_A1 that reads one word per image and 8 neurons and hands them to the chain
transposed. The slot side feeds them to the chains through qn_dist_preload, as the other two
sequencers do, one block of 4N vectors at a time. For N = 4 the neuron tiles that share an output
word are consecutive blocks with lane_tile 0 to 3 (BF16) or 0 to 1 (FP32).

FC_BWD first loads the stationary registers. One idle slot per PE row carries dist_arr_stat_load and
the errors E[n][o] of that row's neuron on the column lanes. Then every feature takes one mode B
slot with valid and last, so every slot emits one vector of N image sums on arr_wb_b_data 9 +
4·log2 N cycles later. For N = 4 each feature takes one slot per group of four neurons, and the
stationary registers are reloaded for each group and each word of features. The writeback adds the
four group sums of a feature as ((T0 + T1) + (T2 + T3)), which is the 16-term tree of the
interface specification, so the result does not depend on N.

The sequencer sends the writeback a header for each output word column (up to 16 features of up to N
images) before the first slot of that column. A header needs one of two column credits, and the
writeback returns the credit once the column's words have left its buffer, so every mode B vector
in flight has room. With ACC the second read stream sends the FP32 words at C to the writeback on
the same channel, image by image, against 16 word credits.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - dist_wb_b_valid, dist_wb_b_head
     - 1, 1
     - One transfer a cycle, no ready. A header when dist_wb_b_head is high, otherwise a word at C.
   * - dist_wb_b_base, dist_wb_b_stride
     - 13, 8
     - Output word of the column's first image, and the words from one image to the next.
   * - dist_wb_b_feats, dist_wb_b_cols, dist_wb_b_groups
     - 5, 5, 2
     - Features (1 to 16), images (1 to N) and neuron groups less one (always 0 for N = 16).
   * - dist_wb_b_fp32, dist_wb_b_acc, dist_wb_b_last, dist_wb_b_tag
     - 1, 1, 1, 3
     - Output format, add the words at C, last column of the command, scoreboard tag.
   * - dist_wb_b_data
     - 256
     - FP32 word at C, in the order the column writes its words.
   * - wb_dist_b_credit, wb_dist_b_word_credit
     - 1, 1
     - One pulse per column buffer and per word at C that the writeback has freed.

The distributor serves one command at a time, and the sequencer of the latest command owns the slot
outputs, so idle slots keep its mode. Preloads and descriptors still owed by the previous command go
out by their own valid bits. The fully connected sequencer issues its first read only after every
read of the other two sequencers has returned. It switches to mode B at its first mode B slot, and only
while it holds the chain credit with no preload owed. After its last mode B slot it waits 4·log2 N +
1 cycles before it reports the command done, so the next command cannot start a mode A slot while
mode B sums are still in the column trees.

Vector sequencer (qn_vseq) and vector unit (qn_vec)
---------------------------------------------------

qn_vseq takes vector commands in order and reads their operands through read ports DIST_V0 and
DIST_V1. It hands qn_vec one group of 16 elements a transfer, already widened to FP32.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - op, tag, imm
     - 8, 3, 32
     - Opcode, scoreboard tag and the command's FP32 immediate.
   * - a, b
     - 16×32, 16×32
     - Operand elements.
   * - act
     - 16
     - Active lanes. Inactive lanes are pad lanes and produce +0.
   * - c_addr, c_fp32
     - 13, 1
     - Output word address (first of two for FP32) and output format.
   * - group_first, group_last, cmd_last
     - 1, 1, 1
     - Reduction group boundaries and the last transfer of the command.

Two more fields serve BIAS_GRAD: c_lane (4 bits) is the output lane of the channel and sum_base
(2 bits) the partial sum of lane 0 of the group, in units of 8. Pooling-forward groups reuse three
fields: imm carries the mask word address, c_lane[3] marks the upper half of the output word and
group_last the group that completes a word.

qn_vec has 8 FP32 lanes, so a group takes two cycles. It assembles output words and sends them to
the writeback. Every operation passes the same add, multiply, multiply chain of a lane, and a step
that has nothing to do gets an identity operand (x + −0 or x × 1), which is exact. A group starts
only after it has reserved room in the output FIFO for every word it will write, so the arithmetic
never stalls. The sigmoid makes six trips through a separate multiply-add loop per element.

qn_vec keeps the issue logic, the sigmoid loop slots, the pooling delay line and the control
pipeline that follows every chain pass to its end. The rest sits in submodules of rtl/vec.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - qn_vec_lane
     - 8
     - Adder and two multipliers of one FP32 lane, and the lane's four BIAS_GRAD partial sums.
   * - qn_vec_pool
     - 8
     - Pre-adder and window compare of 2×2 pooling for one lane.
   * - qn_vec_sigmoid
     - 8
     - Multiply-add loop of the sigmoid for one lane.
   * - qn_vec_tree
     - 1
     - Reduction of the 32 partial sums of a finished BIAS_GRAD channel.
   * - qn_vec_out
     - 1
     - Rounding to BF16, word assembly, the MAXPOOL mask word, the output FIFO and the register
       that drives vec_wb_*.

qn_vec_out gets each finished pass as separate done_* fields with the eight lane results, and the
channel words of qn_vec_tree on tree_word_*. It returns out_pop in every cycle that a word leaves
the FIFO, and qn_vec releases one reservation for it. We size the FIFO in qn_vec (OUT_DEPTH) and
pass it down as the DEPTH parameter, because the reservation limit is computed from the same
number.

Writeback (qn_wb)
-----------------

qn_wb owns write ports WB_A0, WB_A1 and WB_V. It takes drained vectors from the array with their
descriptors, words from the vector unit and words from the update unit.

.. list-table::
   :header-rows: 1

   * - Interface
     - Signals
   * - vector unit words
     - vec_wb_valid, wb_vec_ready, vec_wb_addr[12:0], vec_wb_data[255:0], vec_wb_fmt[1:0],
       vec_wb_grad, vec_wb_last, vec_wb_tag[2:0]
   * - update unit words
     - upd_wb_valid, wb_upd_ready, upd_wb_addr[12:0], upd_wb_data[255:0], upd_wb_fmt[1:0]; the
       pulse wb_upd_written reports each update word accepted by its bank
   * - completions
     - wb_cmd_arr_done, wb_cmd_arr_tag, wb_cmd_vec_done, wb_cmd_vec_tag
   * - screening
     - wb_upd_scr_words[1:0] (words written this cycle with a numeric format),
       wb_upd_scr_nonfinite[5:0] (non-finite values in them), wb_upd_scr_overflow; input
       upd_wb_ls_exp[7:0]

The combine adds the phases of a row in two levels of FP32 adders (QN_FADD_LAT each). An empty
value enters an adder as −0, so an empty operand passes the other through and two empty operands
stay empty, and an empty result is written as +0. Every group passes the same adders, and outside a
combine group each level adds −0, so groups keep their order.

A transposed group goes through a tile store of 4N×N FP32 values. The group's rows are written into
it, and once the last row is in, a reader sends one column vector a cycle, in the order (column
N-1, phase 3) down to (column 0, phase 0), to the same word packing as untransposed results. The
column vector carries the address that the sequencer computed for the row with the same number,
which is the column's address above. To avoid a second store, the next transposed group is written
in the other orientation, row r of a phase going to the line that held column r, and a row waits
until that column has been read, or is read in the same cycle. A transposed group therefore does not
wait for the previous one to be read out. A group that is not transposed waits until the reader is
done. For example, at N = 16 an FP32 group with combine and transpose and words = 2 takes 64 drained
vectors and writes 32 words, rows 0 to 7 of column c at base + c × row_stride and rows 8 to 15 at
the next address.

The tile store is made of N banks, each a qn_ram_rf of 4N words of 32 bits (a fakeregfile_64x64
macro with QN_ASAP7_MACROS). Value (row r, column c) of phase p is placed in bank (r + c) mod N at
address p × N + r. A row then finds its N values in N different banks at one address, and a column
finds them in N different banks at addresses that step with the bank, so every write and every read
takes exactly one word of each bank. In both cases lane i of line x sits in bank (x + i) mod N, so
we rotate a stored row by x lanes on its way to the banks and rotate a read column back by x lanes.
The orientation only decides which of the two accesses uses the stepped address.

.. list-table::
   :header-rows: 1

   * - Access to line x of phase p
     - Lane i holds
     - Bank b
     - Address in bank b
   * - write in orientation 0, read in orientation 1
     - row x, column i
     - (x + i) mod N
     - p × N + x
   * - read in orientation 0, write in orientation 1
     - row i, column x
     - (x + i) mod N
     - p × N + (b − x) mod N

For example, at N = 4 column 2 of phase 1 holds rows 0 to 3 in banks 2, 3, 0 and 1 at addresses
4, 5, 6 and 7, and the next group writes its row 2 of phase 1 to the same four words, lane i going
to bank (2 + i) mod 4.

A stored row is rotated into bank order, registered, and written to the banks one cycle after it
was taken. The write to a line therefore always comes after the read that freed it, since the wrapper
does not allow a read of a word in the cycle it is written. A bank read takes one cycle, and the
column is rotated into lane order on its way to the output register, so a column leaves two cycles
after its read. A vector that is not transposed waits in the write register for one cycle, which
keeps it behind the columns ahead of it. The first column read of a combine group needs one value of
the group's last row, which is written in that same cycle in one bank. We skip the read of that bank
and forward the value from the write register instead. The line metadata (the sequencer's address
and flags of each line) stays in flops. The store keeps the rate of one column a cycle across
back-to-back transposed groups, and every vector leaves the store one cycle later than it did with
the store in flops.

With N < 16 a drained vector fills only part of a word (4 of the 16 BF16 lanes, or half of an
FP32 word, for N = 4), and the scratchpad has no write mask. The distributor therefore issues the
column tiles that share a word as consecutive blocks, starting with lane_tile 0, and marks the last
of them complete. The writeback keeps an assembly buffer of 4N words, one per (row, phase), and
merges each vector into it at lane lane_tile × N. Words are written only with the complete block,
and lanes that no tile covered are written as +0. For example, a BF16 output row of 6 columns at
N = 4 takes two blocks, lane_tile 0 with cols = 4 and lane_tile 1 with cols = 2, and the second
block writes the word with lanes 6 to 15 at +0. A transposed word is assembled in the same way
from row tiles, with lane_tile counting rows and cols the same in every block of the word. At
N = 4 a BF16 column word takes the four blocks of rows 0 to 15. An FP32 column word takes the two
blocks of rows 0 to 7, and rows 8 to 15 form a second pair of blocks with base one higher. The
buffer and its pipeline stage are generated only for N < 16.

Outer products follow the same rule. The distributor splits each column tile of 16 features into
slices of N features and issues the slices of a tile as consecutive blocks, so at N = 4 an FP32
output word of 8 features is written by two blocks (lane_tile 0 and 1). For example, IN = 13 at
N = 4 gives four blocks per neuron tile, with cols = 4, 4, 4 and 1, and the second and the fourth
block complete the two words of the row. With ACC set, each block preloads its accumulators from the
lanes of the target word that it covers.

Mode B results go through qn_wb_b. It fills one of two column buffers with the vectors of a header's
features (and, for N < 16, adds their neuron groups), then writes the column one word a cycle, image
by image, adding the words at C with 8 FP32 adders when the header asks for it. Mode B therefore
keeps full rate for BF16 output, and an FP32 column (two words per image) takes twice as many cycles
as it has features. A column is complete once its last value has landed, either written directly or
by the group adders one or two adder latencies later. A column that ends in the adders can finish in
the same cycle as a younger column with fewer neuron groups, or after it. We keep one full flag per
buffer, set by every path that can finish a column, and drain the buffers in column order, so
qn_wb_b needs no gap between FC_BWD commands. The words enter the array port queues of their address
bit 0 in cycles where the mode A path does not push. The fence of a FC_BWD command goes to both
queues only after every mode A fence that the distributor has promised so far has been pushed. That
includes the fences of younger mode A commands already in flight, so a younger mode A command can
complete before an older FC_BWD command. The scoreboard releases its entries by tag, so this order
does not matter to it.

Every word written from the array or the vector unit is screened in its own format. A BF16 word has
16 values, an FP32 word 8, and a RAW word is not screened. A value is non-finite when its exponent
field is all ones. A word marked grad also reports overflow when a finite value v has
\|v|·2^-e ≥ 2^56, where e is upd_wb_ls_exp, meaning its unbiased exponent is at least 56 + e. A
completion is reported only after the bank has granted the command's last write.

Command processor (qn_cmd)
--------------------------

qn_cmd fetches the ring through the DMA, decodes and validates commands, keeps the scoreboard and
dispatches to four in-order unit queues.

.. list-table::
   :header-rows: 1

   * - Interface
     - Signals
   * - dispatch (one per unit X in dma, dist, vseq, upd)
     - cmd_X_valid, X_cmd_ready, cmd_X_cmd[127:0], cmd_X_tag[2:0]
   * - completion
     - dma_cmd_rd_done, dma_cmd_wr_done (each with _tag and _err), wb_cmd_arr_done, wb_cmd_vec_done,
       upd_cmd_done (each with _tag)
   * - ring fetch
     - cmd_dma_fetch_valid, dma_cmd_fetch_ready, cmd_dma_fetch_addr[39:0], cmd_dma_fetch_beats[3:0];
       beats return on dma_cmd_fetch_valid, dma_cmd_fetch_data[255:0], dma_cmd_fetch_resp[1:0],
       dma_cmd_fetch_last, always accepted; cmd_dma_fetch_run (flop terms: not stopped by a soft
       reset, not waiting for the kept tail, not halted), dma_cmd_fetch_withdraw (pulse: a taken
       request was dropped before its AR)
   * - update queue extras
     - cmd_upd_skip (COMMIT that must skip: malformed or discarded), cmd_upd_index[15:0] (ring index
       of the command, for ERR_INDEX of a table fault)
   * - faults to qn_upd
     - cmd_upd_fault (pulse in program order), cmd_upd_set_pending (soft reset with a step open)
   * - registers
     - ring base, log2 size, head, tail write, enable, abort, halt clear, soft reset request from
       qn_regs; tail, error index and cause, fetch halt, halted, busy, soft reset busy, ENABLE clear
       and the tail to keep over a soft reset back to qn_regs

A DMA command is dispatched once to qn_dma, which completes a load on dma_cmd_rd_done and a store on
dma_cmd_wr_done. The _err signals carry the AXI response of the command (0 OKAY, 2 SLVERR, 3 DECERR,
the first error seen). qn_upd decides from its own state whether a fault belongs to the open step or
sets the pending-fault flag. Because STEP_BEGIN and COMMIT are barriers, that state agrees with
program order at every point where qn_cmd raises the fault of a command. The scoreboard releases an
entry on its completion. Faults are raised in program order: a malformed command when it reaches
dispatch, an error completion when it arrives (the DMA sends it when the command completes, see
qn_dma), and a ring fetch error when dispatch reaches the first lost index. This puts every fault in
the step that holds the faulting command.

The fetcher (qn_cmd_fetch) keeps its tail and its fetch pointer modulo the current ring size. Both
are masked with the size in every cycle, so a RING_LOG2 write that shrinks the ring under the tail
is applied at the next edge. The tail loaded at a soft reset is masked too, because the index of a
queued command may come from a larger ring. A burst plan uses a start, a count of commands
available and a distance to the block end that were registered in the cycle before, so no plan is
made in the two cycles after a ring size change. qn_regs masks the RING_TAIL read with the current
size whatever its source (the fetcher's tail, a tail write on its way or the tail kept over a soft
reset), so a read right behind the RING_LOG2 write already returns the reduced value. RING_HEAD is
kept as written, and both units compare it with the tail modulo the ring size. For example, a tail
of 47 in a ring of 64 becomes 15 when RING_LOG2 is set to 4, and the next fetch starts at the beat
of index 15.

An abort is raised in the first cycle that no error completion takes and no STEP_BEGIN holds the
scoreboard. It waits for a STEP_BEGIN because qn_upd opens the step only at the end of it. It does
not wait for a COMMIT, so an abort that reaches qn_upd before the decision skips the step and a
later one sets the pending-fault flag.

DMA (qn_dma)
------------

qn_dma takes DMA commands in order and overlaps a load with a later store and a store with a later
load, except where their memory ranges overlap. It owns read port DMA and write port DMA of the
scratchpad. The read engine serves ring fetches (ARID QN_FETCH_ID) and loads (ARID = slot), and the
write engine serves stores and health records (AWID QN_WR_ID). Each engine retires its commands in
order through its own qn_dma_retire, which holds the tag, the first error and the issued flag of up
to eight commands. The engine tells it which entries still wait for scratchpad words (loads) or B
responses (stores). The oldest entry completes, with its first error, once its last burst has been
issued and nothing is left to wait for, so a failing command completes only after every older
command of its engine and, for a load, after the words of its OKAY beats are written. axi_bready
comes from a flop that is low in reset and rises one cycle after the unit reset is released, so the
port is not part of the reset tree. No write can be outstanding in that cycle.

The read engine takes one ring fetch at a time. Fetching is on while regs_dma_enable (CTRL.ENABLE
straight from qn_regs) and cmd_dma_fetch_run are both high. qn_dma and qn_cmd each form that AND
from the same flops, and a request is taken only in a cycle in which it is on, so neither unit has
a path from an input port to an output port. A taken fetch waits in its own slot until the AR
register is free, and unlike a load burst it never waits in the skid register, so it can still be
dropped. If fetching goes off (ENABLE cleared, a soft reset stopping the fetcher or a fetch error
halting it) while the fetch waits, qn_dma_rd drops it and pulses dma_cmd_fetch_withdraw in the
next cycle.
qn_cmd then takes the burst record off and gives its queue room back, as it does for a request the
DMA has not taken. A fetch whose ARVALID is already up runs to its last beat, and qn_cmd discards
its beats. This way no ring read goes out with the base or start of an earlier ENABLE period.

qn_regs sets STATUS.BUSY from three terms: its own comparison of RING_HEAD with the tail while
fetching is enabled and not halted, cmd_regs_busy for the commands queued, in decode or in the
scoreboard of qn_cmd, and dma_regs_fetch_busy for a ring read on AXI. The DMA flag rises at the
edge at which the read goes onto ARVALID and falls at the edge after its last beat has been handed
to qn_cmd, which is the edge at which qn_cmd moves the tail and queues that beat. A planned fetch,
or one still waiting for the AR register, counts in none of the terms, because it is withdrawn when
fetching stops. With no command queued, BUSY therefore falls in the first cycle after a CTRL write
clears ENABLE unless a ring read is already on AXI. All three terms come from flops, and qn_regs
uses BUSY only behind its own registers.

.. list-table::
   :header-rows: 1

   * - Interface
     - Signals
   * - health record
     - upd_dma_rec_valid, dma_upd_rec_ready, upd_dma_rec_addr[39:0], upd_dma_rec_data[255:0];
       completion dma_upd_rec_done with dma_upd_rec_err
   * - screening
     - dma_upd_scr_word, dma_upd_scr_nonfinite[4:0] for each word a load writes
   * - drain
     - dma_idle (no command, no outstanding AXI transaction)
   * - ring read busy
     - dma_regs_fetch_busy to qn_regs (flop: a ring fetch from ARVALID through the cycle its last
       beat goes to qn_cmd)

Update unit (qn_upd)
--------------------

qn_upd runs STEP_BEGIN and COMMIT from its queue and keeps the health state. It reads the scratchpad
through read port UPD, writes masters and BF16 copies through the writeback, and sends the health
record through the DMA. It gives qn_regs the loss-scale exponent, clean counter, step counter,
pending-fault flag, the health record and the pulses upd_regs_step_done and upd_regs_step_skipped.
It takes from qn_regs the loss-scale write (value and strobe), minimum, maximum, growth interval,
clip threshold, record base and size, the pending-fault clear and the error cause
(regs_upd_err_cause), which it copies into the health record at the first fault of a step.

The unit is built from the seven modules below. Only qn_upd_persistent is on the hard reset, so the
loss-scale state, the counters and the pending-fault flag survive a soft reset. qn_upd_pass walks
the commit table in all three walks (table check, pass 1, pass 2) and hands each pass 2 element to
qn_upd_pass_two, which owns the writeback port. The sequencer in qn_upd tells qn_upd_record when to
send the health record and when to publish it, and qn_upd_record owns the record port of the DMA
and the health and error registers.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
     - Reset
   * - qn_upd
     - Step state and flags, STEP_SKIPPED, the COMMIT decision and the step and commit sequencer
     - unit_rst_n (rst_n for the instance of qn_upd_persistent)
   * - qn_upd_record
     - Record address and contents, the record handshake with the DMA, the published health fields
       and the error pulses of a bad table or a failed record write
     - unit_rst_n
   * - qn_upd_persistent
     - Loss-scale exponent, clean counter, step counter, pending-fault flag, input registers of
       cmd_upd_fault, cmd_upd_set_pending and regs_upd_pend_clear
     - rst_n
   * - qn_upd_pass
     - Table walker, scratchpad reads, landing FIFO, serializer, pass 1 screen, square and partial
       sums, per-entry step factor k
     - unit_rst_n
   * - qn_upd_fpu
     - The shared FP32 multiplier and adder with their operand selection, and the descale factor
       2^-e
     - none (pipeline registers only)
   * - qn_upd_pass_two
     - Master delay of W + k*g, the BF16 copy, word assembly, the queue and output register to the
       writeback, count of open writeback words
     - unit_rst_n
   * - qn_upd_norm
     - Reciprocal square root of the sum of squares, norm and clip factor
     - unit_rst_n

Shared FP32 units
~~~~~~~~~~~~~~~~~

Pass 1, the step factor, the norm sequence and pass 2 never run at the same time, so they share two
FP32 multipliers and one FP32 adder. The first multiplier and the adder are placed in qn_upd_fpu,
and the second multiplier is placed in qn_upd_pass. The first multiplier descales the gradient in
pass 1, forms k in the scale step of each entry, multiplies k by g in pass 2 and runs the
multiplications of the norm sequence. The second multiplier squares the descaled gradient. The
adder accumulates the four partial sums in pass 1, adds W + k*g in pass 2 and runs the additions of
the norm sequence. The operands are chosen by the busy flag of qn_upd_norm first, then by the scale
step of the walker, then by the walk mode. Every user sees the operand order and the latency it had
with units of its own, so the results are the same bit for bit.

The units advance with pipe_advance, the stall of the pass 2 pipeline, which qn_upd_pass_two
drives as its element_ready output. It is high whenever the pass 2 queue is empty, which holds in
pass 1, in the scale step and during the norm sequence, so there the units run every cycle as
before.

Buffers
~~~~~~~

The landing FIFO holds four words. In pass 2 the serializer takes a gradient and a master word
every nine cycles, so four words keep the next two pairs in flight, about 18 cycles of work against
a read that returns QN_SPAD_RD_LAT cycles after its grant. The queue in front of the writeback holds
four words. It stalls the pass 2 pipeline when it holds more than two, because a master word and
the copy word behind it can still arrive after the stall. The formal harness checks that neither
FIFO is ever pushed while full.

The lane and word of a pass 2 result are counted at the pipeline output instead of being carried
through the nine stages of the multiplier and adder. Results leave in element order, and the walker
starts a table entry only after pass 2 has drained, so both counters are cleared at the start of
each entry.

Area
~~~~

The table gives the cells of the synthesized unit (``make synth UNIT=qn_upd``, report
synth_stat.txt) before and after the sharing of the FP32 units and the smaller buffers. Each module
is counted without its FP32 units, which have rows of their own, and the FIFOs are flattened into
the module that holds them. The figures were taken before qn_upd_record and qn_upd_fpu were split
off, so the row of qn_upd includes the record logic and the row of qn_upd_pass includes the operand
selection. The setup slack of the synthesized netlist at the slow corner went from
+78 ps to +30 ps. The worst path still runs from the regs_upd_clip input through the norm operand
select into the multiplier, and it now passes one more select.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells before
     - Cells after
   * - qn_upd, own logic
     - 2,765
     - 2,765
   * - qn_upd_persistent
     - 548
     - 605
   * - qn_upd_norm, own logic
     - 2,455
     - 2,410
   * - qn_upd_pass, own logic with the landing FIFO
     - 16,488
     - 11,012
   * - qn_upd_pass_two, own logic with the queue
     - 15,626
     - 9,381
   * - FP32 multipliers (5 before, 2 after)
     - 26,075
     - 10,480
   * - FP32 adders (3 before, 1 after)
     - 6,801
     - 2,173
   * - Whole unit
     - 70,758
     - 38,826
   * - Flops with reset / without reset
     - 1,365 / 7,933
     - 1,361 / 4,395

