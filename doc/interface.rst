Quadrant-NPU interface specification
====================================

Quadrant-NPU runs the forward, backward and weight-update passes of small convolutional networks.
Firmware writes 128-bit commands into a ring in system memory and rings a doorbell. The engine
fetches the commands, checks them and runs them on a 16×16 array of BF16 multipliers with FP32
accumulation, a vector unit and an update unit, all working out of a 256 KiB scratchpad. Tensors,
weights and health records move over one AXI4 manager port. Firmware controls the engine through an
APB register port and one interrupt.

A training step is the run of commands from STEP_BEGIN to COMMIT. COMMIT changes the FP32 master
weights only if nothing went wrong in the step. Otherwise the masters stay bit-identical, the
power-of-two loss scale halves and the step is reported as skipped.

This document is the reference for everything that can be observed at the ports and registers. The
reference model and the tests are written from it. Constants named here are also localparams in
rtl/include and macros in sw/qn_regs.h.

Ports
-----

Everything runs on ``clk``. ``ARRAY_DIM`` (N) is the only top-level parameter. It is 16 in the
product and 4 in layout runs.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - clk
     - in
     - 1
     - Core clock, 533 MHz
   * - rst_n
     - in
     - 1
     - Active-low reset, asserted asynchronously, released synchronously inside the block
   * - apb_paddr
     - in
     - 12
     - APB address (byte address of a 32-bit register)
   * - apb_psel, apb_penable, apb_pwrite
     - in
     - 1 each
     - APB control
   * - apb_pwdata
     - in
     - 32
     - APB write data
   * - apb_prdata
     - out
     - 32
     - APB read data
   * - apb_pready
     - out
     - 1
     - High out of reset, with no wait states (see Reset)
   * - apb_pslverr
     - out
     - 1
     - Error response for an unmapped or unaligned address
   * - axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arvalid
     - out
     - 6, 40, 8, 3, 2, 1
     - AXI read address
   * - axi_arready
     - in
     - 1
     -
   * - axi_rid, axi_rdata, axi_rresp, axi_rlast, axi_rvalid
     - in
     - 6, 256, 2, 1, 1
     - AXI read data
   * - axi_rready
     - out
     - 1
     -
   * - axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awvalid
     - out
     - 6, 40, 8, 3, 2, 1
     - AXI write address
   * - axi_awready
     - in
     - 1
     -
   * - axi_wdata, axi_wstrb, axi_wlast, axi_wvalid
     - out
     - 256, 32, 1, 1
     - AXI write data
   * - axi_wready
     - in
     - 1
     -
   * - axi_bid, axi_bresp, axi_bvalid
     - in
     - 6, 2, 1
     - AXI write response
   * - axi_bready
     - out
     - 1
     -
   * - irq
     - out
     - 1
     - Level interrupt, the OR of the enabled pending causes, registered

Every AXI transfer is an INCR burst (ARBURST/AWBURST = 1) of 1 to 8 full 32-byte beats
(ARSIZE/AWSIZE = 5) with every write strobe set. No burst crosses a 4 KiB boundary. Read IDs 0 to
31 belong to loads and ID 32 to ring fetches. Every write uses ID 0. Read data may return out of
order and interleaved across IDs, in order within an ID. The engine keeps BREADY high except in
reset. It may hold RREADY low while its landing buffer for load data is full, but a ring fetch is
only issued into command queue entries already reserved for it.

Reset
-----

While rst_n is low no port accepts a transfer. apb_pready, axi_rready and axi_bready are low and
every valid output is low. The AXI interconnect must be reset together with the engine. A hard reset
returns every register to its reset value and every unit to idle. It does not clear the
scratchpad, whose contents are unknown afterwards. A hard reset during COMMIT can leave the masters
partly updated, so firmware reloads them after any hard reset. The first APB access and the first
doorbell may come in the first cycle after rst_n rises. apb_pready, axi_rready and axi_bready rise
up to three cycles after rst_n, so an APB access in those cycles gets wait states.

Soft reset is requested by writing 1 to CTRL.SOFT_RESET. It is meant for recovery without
resetting the interconnect. The engine then

1. clears CTRL.ENABLE at the edge of the write, also when the write sets ENABLE, and stops issuing
   ring fetches,
2. drops every command that was fetched but not yet dispatched,
3. lets every dispatched command finish, including a running COMMIT and its health record, and
   completes every outstanding AXI transaction,
4. sets RING_TAIL to the ring index of the first dropped command (it keeps its value when nothing
   was dropped), and fetching resumes only from the restored RING_TAIL,
5. sets the pending-fault flag if a step was open, because that step is abandoned without a record,
6. returns every unit to its reset state and raises the SOFT_RESET interrupt cause.

STATUS.SOFT_RESET reads 1 from the write until the last step. During the unit reset of the last
step RREADY and BREADY are low for a few cycles, when no AXI transaction is outstanding. Whether a
fault during the drain raises STEP_SKIPPED is not specified. The APB registers keep their values
(configuration, ring pointers, loss-scale state, step counter, health record, counters) except as
listed, and the scratchpad keeps its contents. The loss-scale exponent, the clean-step counter, the
pending-fault flag and a held loss-scale write are kept, and STATUS.HALTED is cleared. Firmware
checks RING_TAIL and RING_HEAD and sets CTRL.ENABLE again to resume.

Registers
---------

All registers are 32 bits wide. Addresses that are not listed, or not a multiple of 4, answer with
apb_pslverr high, read as 0 and ignore writes. Writes to read-only registers are ignored without an
error. Fields not listed read as 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x514E0100
     - Block identification
   * - 0x004
     - CTRL
     - RW, W1
     - 0
     - [0] ENABLE (RW). [1] ABORT, [2] SOFT_RESET, [3] HALT_CLEAR, [4] PEND_CLEAR: write 1 to act,
       read as 0
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] IN_STEP, [2] HALTED, [3] SOFT_RESET, [4] PENDING, [5] STEP_FAULTED,
       [6] COMMITTING
   * - 0x010
     - RING_BASE_LO
     - RW
     - 0
     - [31:8] ring base address bits 31:8 (the ring is 256-byte aligned)
   * - 0x014
     - RING_BASE_HI
     - RW
     - 0
     - [7:0] ring base address bits 39:32
   * - 0x018
     - RING_LOG2
     - RW
     - 4
     - [4:0] log2 of the ring size in commands, 4 to 16. Writes outside that range are ignored.
   * - 0x01C
     - RING_HEAD
     - RW
     - 0
     - [15:0] index of the next command firmware will write. A write is the doorbell. Reads back as
       written and is used modulo the ring size.
   * - 0x020
     - RING_TAIL
     - RW
     - 0
     - [15:0] index of the next command the engine fetches. Writable only while CTRL.ENABLE is 0.
   * - 0x024
     - ERR_INDEX
     - RO
     - 0
     - [15:0] ring index of the last error
   * - 0x028
     - ERR_CAUSE
     - RO
     - 0
     - [7:0] cause code of the last error
   * - 0x030
     - IRQ_STATUS
     - W1C
     - 0
     - Pending interrupt causes (table below)
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0
     - Enable of each cause
   * - 0x040
     - LS_EXP
     - RW
     - 16
     - [7:0] loss-scale exponent e, two's complement. Reads the current e. A write is applied at the
       next STEP_BEGIN. The engine keeps e within −126 to 127 and takes a smaller written value or
       LS_MIN as −126.
   * - 0x044
     - LS_MIN
     - RW
     - 0
     - [7:0] minimum of e, two's complement
   * - 0x048
     - LS_MAX
     - RW
     - 24
     - [7:0] maximum of e, two's complement
   * - 0x04C
     - LS_INTERVAL
     - RW
     - 1000
     - [15:0] clean steps before e grows
   * - 0x050
     - LS_CLEAN
     - RO
     - 0
     - [15:0] clean-step counter
   * - 0x054
     - CLIP
     - RW
     - 0x7F800000
     - FP32 clip threshold c (the reset value is +infinity)
   * - 0x058
     - REC_BASE_LO
     - RW
     - 0
     - [31:5] health record base address bits 31:5
   * - 0x05C
     - REC_BASE_HI
     - RW
     - 0
     - [7:0] health record base address bits 39:32
   * - 0x060
     - REC_LOG2
     - RW
     - 0
     - [3:0] log2 of the number of record slots, 0 to 12. Writes outside that range are ignored.
   * - 0x064
     - STEP_COUNT
     - RO
     - 0
     - Number of the most recent step (incremented by every accepted STEP_BEGIN)
   * - 0x068
     - SKIP_STEP
     - RO
     - 0
     - Step number latched when STEP_SKIPPED is raised
   * - 0x070
     - H_STEP
     - RO
     - 0
     - Health record: step number
   * - 0x074
     - H_NORM
     - RO
     - 0
     - Health record: gradient norm (FP32)
   * - 0x078
     - H_NONFINITE
     - RO
     - 0
     - Health record: non-finite values screened in the step
   * - 0x07C
     - H_FLAGS
     - RO
     - 0
     - Health record: [0] skipped, [13:8] skip causes, [23:16] e of the step, [31:24] e after it
   * - 0x080
     - PERF_CTRL
     - W1
     - 0
     - [0] CLEAR: write 1 to clear the three counters
   * - 0x084, 0x088
     - PERF_CYC_LO, _HI
     - RO
     - 0
     - Cycles with STATUS.BUSY set
   * - 0x08C, 0x090
     - PERF_BUSY_LO, _HI
     - RO
     - 0
     - Cycles in which the array sequencer holds a command
   * - 0x094, 0x098
     - PERF_MAC_LO, _HI
     - RO
     - 0
     - Active MAC operations

A read of a _LO counter register copies the upper half into a holding register that the next read
of the matching _HI register returns, so firmware reads a consistent 64-bit value as LO then HI.

STATUS.BUSY is set while the ring holds unfetched commands with fetching enabled and not halted, or
any command is queued, in flight or being discarded. IN_STEP is set between an accepted STEP_BEGIN
and the end of its COMMIT. STEP_FAULTED is set when the open step will be skipped. COMMITTING is set
while a COMMIT runs.

A read samples its register at the clock edge that ends the setup phase (PSEL high, PENABLE low),
and apb_prdata and apb_pslverr are driven from registers in the access phase. An update that takes
effect at that edge or later, whether by hardware or by an APB write, is seen only by the next read.
A write takes effect at the edge that ends its access phase, so a read issued back to back after a
write returns the written value. The copy of the upper counter half by a _LO read is made at the
same edge as the sample. For example, if STEP_DONE is raised in the setup cycle of an IRQ_STATUS
read, or in its access cycle, that read returns bit 0 clear and the following read returns it set.
A cause raised in the cycle before the setup cycle is returned by the read.

Where an APB write and a hardware update meet on one register in the same cycle, the outcome is:

.. list-table::
   :header-rows: 1

   * - Register
     - Outcome
   * - IRQ_STATUS
     - A cause set by hardware in the cycle of a write-one-to-clear stays set.
   * - STATUS.PENDING (CTRL.PEND_CLEAR)
     - The clear takes effect within three cycles of the write. A flag set by hardware in the cycle
       the clear takes effect stays set.
   * - LS_EXP, LS_MIN, LS_MAX, LS_INTERVAL
     - Writes are held and applied at the next STEP_BEGIN, so they never meet an update of e or of the
       clean counter. A later write before that STEP_BEGIN replaces an earlier one. A write in the
       cycle in which a STEP_BEGIN takes the held values is applied at the STEP_BEGIN after it.
       LS_MIN, LS_MAX and LS_INTERVAL read back the written value.
   * - PERF_* (PERF_CTRL.CLEAR)
     - The counter reads 0 after the cycle of the clear, dropping that cycle's increment.
   * - RING_TAIL
     - A write while CTRL.ENABLE is 1 is ignored. While ENABLE is 0 the engine does not move the tail,
       except the soft reset itself. A write while STATUS.SOFT_RESET is 1 is ignored, because the
       soft reset sets the tail.
   * - ERR_INDEX, ERR_CAUSE
     - Two errors in one cycle record the one of the older command.
   * - CTRL.ENABLE, CTRL.SOFT_RESET
     - A soft reset clears ENABLE even against a write of 1 in the same cycle. A write of ENABLE or
       SOFT_RESET while STATUS.SOFT_RESET is 1 is ignored.
   * - RING_BASE, RING_LOG2, CLIP, REC_BASE, REC_LOG2, CTRL.HALT_CLEAR
     - RING_BASE and RING_LOG2 are written only while CTRL.ENABLE is 0, CLIP, REC_BASE and REC_LOG2
       only while STATUS.COMMITTING is 0, and CTRL.HALT_CLEAR only while STATUS.BUSY is 0.

Interrupts
----------

irq is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. It is driven from a register, one
cycle after the cause is set.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Raised when
   * - 0
     - STEP_DONE
     - A COMMIT has finished, its record is written and the health registers have changed
   * - 1
     - STEP_SKIPPED
     - The open step is first known to be skipped (once per step)
   * - 2
     - ERROR
     - A malformed command, an error response, an abort or a failed record write
   * - 3
     - FETCH_HALT
     - A ring fetch got an error response and fetching halted
   * - 4
     - IDLE
     - STATUS.BUSY falls
   * - 5
     - SOFT_RESET
     - A soft reset has finished

The command ring
----------------

The ring holds 2^RING_LOG2 commands of 16 bytes at RING_BASE. Command i of the ring lies at
RING_BASE + 16 × (i mod 2^RING_LOG2). Firmware writes commands at RING_HEAD and then writes
RING_HEAD. The engine fetches from RING_TAIL while CTRL.ENABLE is set and fetching is not halted,
and the ring is empty when RING_TAIL equals RING_HEAD. RING_TAIL is kept modulo the ring size.
Clearing ENABLE stops fetching, and the beats of ring fetches still outstanding at that time are
discarded. When ENABLE is set again the engine fetches from RING_TAIL, so firmware may move
RING_TAIL or RING_BASE while ENABLE is 0.

Fetches are bursts of whole 32-byte beats with ID 32, so one beat carries commands 2k and 2k+1 in its
low and high halves. A burst never crosses a 256-byte boundary. The engine reads a command only
into a command queue entry it has already reserved, so the command queue never holds back ring data,
though a ring beat can wait while the landing buffer is full. The tail advances past each command
that arrives with an OKAY response.

Commands run in ring order as far as any result can tell (see Ordering). A ring fetch that gets
SLVERR or DECERR halts fetching. Every command that arrived before the error runs. The tail stays at
the first command lost, which becomes ERR_INDEX. When dispatch reaches that index, the engine
records the fault with cause FETCH_SLVERR or FETCH_DECERR, raises ERROR and handles it like any other
fault (see Errors). FETCH_HALT is raised when the error arrives. Writing CTRL.HALT_CLEAR resumes
fetching at the tail.

Command format
--------------

A command is 128 bits, bit 0 being bit 0 of its first byte. Bits [7:0] hold the opcode. Reserved
bits are ignored. Scratchpad addresses are 13-bit word addresses. Sizes encoded as "minus one" hold
the value less one, so they are never zero.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Unit
     - Operation
   * - 0x00
     - NOP
     - none
     - Nothing
   * - 0x01
     - LOAD
     - DMA
     - Memory to scratchpad, no conversion
   * - 0x02
     - LOAD_CVT
     - DMA
     - FP32 memory to BF16 scratchpad
   * - 0x03
     - STORE
     - DMA
     - Scratchpad to memory, no conversion
   * - 0x04
     - STORE_CVT
     - DMA
     - BF16 scratchpad to FP32 memory
   * - 0x10
     - CONV_FWD
     - array
     - Convolution, forward
   * - 0x11
     - CONV_BWD
     - array
     - Convolution, backward data
   * - 0x12
     - CONV_WGRAD
     - array
     - Convolution, weight gradient
   * - 0x18
     - FC_FWD
     - array
     - Fully connected, forward
   * - 0x19
     - FC_BWD
     - array
     - Fully connected, backward data
   * - 0x1A
     - OUTER
     - array
     - Outer product accumulate
   * - 0x20 to 0x2D
     - vector operations
     - vector
     - See Vector operations
   * - 0x30
     - STEP_BEGIN
     - update
     - Open a training step
   * - 0x31
     - COMMIT
     - update
     - Close the step and update the masters

DMA transfers (LOAD, LOAD_CVT, STORE, STORE_CVT)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [9:8]
     - FMT
     - Format of the loaded scratchpad words: 0 BF16, 1 FP32, 2 RAW. Loads only.
   * - [15:10]
     - LEN0
     - Scratchpad words per row, minus one
   * - [28:16]
     - SPAD
     - Scratchpad word address
   * - [66:32]
     - MEM
     - Memory address bits 39:5
   * - [72:67]
     - LEN1
     - Rows per plane, minus one
   * - [78:73]
     - LEN2
     - Planes, minus one
   * - [94:79]
     - MSTR1
     - Memory row stride in 32-byte units
   * - [110:95]
     - MSTR2
     - Memory plane stride in 32-byte units
   * - [118:111]
     - SSTR1
     - Scratchpad row stride in words
   * - [127:119]
     - SSTR2
     - Scratchpad plane stride in words

Word w of row r of plane p is scratchpad word SPAD + p·SSTR2 + r·SSTR1 + w. Its memory location is
MEM·32 + (p·MSTR2 + r·MSTR1)·32 + w·32 without conversion. With conversion the memory side holds FP32
values and the word takes two beats at MEM·32 + (p·MSTR2 + r·MSTR1)·32 + w·64, the first beat giving
lanes 0 to 7 and the second lanes 8 to 15. Memory is little-endian and a scratchpad word has the
byte order of a beat, so lane k of a BF16 word is bytes 2k and 2k+1.

LOAD copies bits unchanged. LOAD_CVT rounds each FP32 value to BF16 (see Numerics). STORE_CVT widens
each BF16 value to FP32, and a NaN becomes the canonical FP32 NaN. Where a command names one scratchpad word or one memory location more than
once as a destination, that destination ends up holding one of the values written to it, and which
one is not specified.

Array commands
~~~~~~~~~~~~~~

Convolution commands (CONV_FWD, CONV_BWD, CONV_WGRAD):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [11:8]
     - EDGE
     - Padded edges: [8] top, [9] bottom, [10] left, [11] right
   * - [14:12]
     - PAD
     - Padding width P at each padded edge
   * - [15]
     - FP32
     - Output in FP32 (otherwise BF16). CONV_WGRAD always writes FP32.
   * - [28:16]
     - A
     - Input map address (CONV_BWD: the output error map)
   * - [41:29]
     - B
     - Kernel address (CONV_WGRAD: the output error map)
   * - [54:42]
     - C
     - Output address (CONV_WGRAD: the FP32 kernel gradient)
   * - [55]
     - ACC
     - CONV_WGRAD only: add into the existing gradient at C. CONV_FWD and CONV_BWD ignore it.
   * - [61:56]
     - CIN
     - Input channels of the layer, minus one
   * - [67:62]
     - COUT
     - Output channels of the layer, minus one
   * - [73:68]
     - H
     - Rows of the map read at A (CONV_WGRAD: of the input map), minus one
   * - [79:74]
     - W
     - Columns of that map, minus one
   * - [83:80]
     - K
     - Kernel size, minus one (square kernels)

Fully connected commands and OUTER:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15]
     - FP32
     - Output in FP32 (otherwise BF16). OUTER always writes FP32.
   * - [28:16]
     - A
     - FC_FWD, FC_BWD: weights. OUTER: error s.
   * - [41:29]
     - B
     - FC_FWD: activations. FC_BWD: output errors. OUTER: activations x.
   * - [54:42]
     - C
     - FC_FWD: outputs. FC_BWD: input errors. OUTER: FP32 target.
   * - [55]
     - ACC
     - FC_FWD, FC_BWD, OUTER: add into the existing FP32 values at C (requires FP32)
   * - [59:56]
     - IMG
     - Images, minus one (1 to 16)
   * - [69:60]
     - IN
     - Input features, minus one
   * - [79:70]
     - OUT
     - Output neurons, minus one

Vector commands
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [8], [9], [10]
     - A_FP32, B_FP32, C_FP32
     - Operand formats: 1 FP32, 0 BF16
   * - [28:16], [41:29], [54:42]
     - A, B, C
     - Operand addresses
   * - [63:56]
     - CH
     - Channels, minus one
   * - [69:64]
     - H
     - Rows, minus one
   * - [75:70]
     - W
     - Columns, minus one
   * - [127:96]
     - IMM
     - FP32 immediate

STEP_BEGIN has no fields. COMMIT:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [28:16]
     - TABLE
     - Address of the commit table
   * - [39:32]
     - ENTRIES
     - Table entries, minus one

A commit table entry is one RAW scratchpad word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [12:0]
     - GRAD
     - FP32 gradient buffer (data region)
   * - [28:16]
     - MASTER
     - FP32 masters (master region)
   * - [44:32]
     - COPY
     - BF16 copy of the masters (data region)
   * - [78:64]
     - COUNT
     - Elements, a nonzero multiple of 16, at most 16384
   * - [127:96]
     - ETA
     - Learning rate η (FP32)

Scratchpad and tensor layout
----------------------------

The scratchpad holds 8192 words of 256 bits. Words 0 to 6143 are the data region and words 6144 to
8191 the master region. One word holds 16 BF16 values or 8 FP32 values, lane 0 in bits [15:0] or
[31:0]. Every tensor starts on a word boundary, its innermost dimension is padded to whole words,
writers put +0 in pad lanes and readers ignore them.

.. list-table::
   :header-rows: 1

   * - Tensor
     - Order, outer to inner
     - Word address of an element
   * - Map (activations, errors)
     - channel, row, column
     - base + (c·H + y)·R + x div L, with R = ceil(W / L)
   * - Convolution kernel
     - output-channel tile, input channel, ky, kx, 16 output channels
     - base + ((co div 16 · CIN + ci)·K + ky)·K + kx (BF16), lane co mod 16
   * - Convolution kernel gradient (FP32)
     - as the kernel
     - base + 2·(((co div 16 · CIN + ci)·K + ky)·K + kx) + (co mod 16) div 8, lane co mod 8
   * - Fully connected weights
     - output neuron, input feature
     - base + o·ceil(IN / L) + i div L
   * - Fully connected activations, errors
     - image, feature
     - base + n·ceil(F / L) + f div L
   * - Bias vectors
     - channel
     - base + c div L

L is 16 for BF16 and 8 for FP32. The lane of an element is its innermost index mod L unless given.
The kernel gradient always takes both words of a pair, so a last output-channel tile of at most 8
channels still has its second word written (as +0) and counted in the operand range.

Numerics
--------

BF16 values are widened to FP32 exactly. The product of two BF16 values is formed in FP32 with
round-to-nearest-even, which is exact unless the result leaves the normal FP32 range. FP32 additions
and multiplications round to nearest even. No operation is fused. Rounding FP32 to BF16 is
round-to-nearest-even and overflows to infinity. Subnormal inputs and results are kept everywhere,
and signed zeros follow IEEE 754 (x + (−x) = +0, −0 + −0 = −0). Every NaN an operation produces is
the canonical quiet NaN, FP32 0x7FC00000 and BF16 0x7FC0. LOAD and STORE copy bits unchanged.

Reductions use empty accumulators. An accumulator starts empty (or with a preloaded value), its
first term replaces the empty state and every later term is added with one FP32 addition in the
stated order. A term that falls on padding or an inactive lane is skipped, never added as +0. An
accumulator that stays empty gives +0. Where partial sums are combined, an empty operand passes the
other operand through unchanged, and two empty operands give an empty result. A preloaded NaN that
no term reaches is also written as the canonical NaN.

Array operations
----------------

N is the array dimension (16). Some orders depend on N, so the reference model takes N as a
parameter. Results are rounded to BF16 only at the end, unless FP32 output is selected.

Convolution forward
~~~~~~~~~~~~~~~~~~~

Let pt, pb, pl and pr be P at the padded edges and 0 elsewhere. The input map A has CIN channels of
H×W, the kernel B has COUT output channels, and the output C has COUT channels of OH×OW with
OH = H + pt + pb − K + 1 and OW = W + pl + pr − K + 1. Each output is reduced over
(ci, ky, kx) in that order, ci outermost, of the terms

  kernel[co][ci][ky][kx] × A[ci][oy + ky − pt][ox + kx − pl]

where a term whose input position lies outside the H×W map is a padding tap and is skipped. A map
that is a row band of a larger map is handled by giving the band's rows as H and marking as padded
only the edges that are real map edges. Example: a 32-row map in bands of 8 output rows with K = 3
and P = 1 uses H = 9 and EDGE top for the first band, H = 10 and no vertical edge for the middle
bands, and H = 9 with EDGE bottom for the last band.

Convolution backward data
~~~~~~~~~~~~~~~~~~~~~~~~~

A holds the output error of the layer (COUT channels of H×W), B the layer's kernel in its forward
layout and C receives the input error (CIN channels of OH×OW, sizes as above). Each output is
reduced over (co, ky, kx) in that order of

  kernel[co][ci][K − 1 − ky][K − 1 − kx] × A[co][oy + ky − pt][ox + kx − pl]

with padding taps skipped. The kernel is used rotated by 180° and channel-transposed. For a forward
pass with padding P the backward pass uses padding K − 1 − P.

Convolution weight gradient
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A holds the layer input (CIN channels of H×W), B the output error (COUT channels of OH×OW, sizes as
above) and C the FP32 kernel gradient G. The slots s = (ci·K + ky)·K + kx number the S = CIN·K²
kernel positions. Positions q = oy·OW + ox number the output map in row-major order. The term of
slot s at position q is

  B[co][oy][ox] × A[ci][oy + ky − pt][ox + kx − pl]

and is skipped where the input position lies outside the map. The slots are processed in passes of
4N. A slot in a full pass, or in a last pass of more than N slots, reduces its terms over q in
increasing order, starting from the value at C when ACC is set. In a last pass of at most N slots,
position q belongs to phase q mod 4, each phase reduces its positions in increasing order, phase 0
starts from the value at C when ACC is set, and the four phase sums are combined as
((a0 + a1) + (a2 + a3)). For N = 16 and a 16-channel 3×3 layer the passes hold slots 0 to 63, 64 to
127 and 128 to 143, the last being the split one.

Fully connected forward
~~~~~~~~~~~~~~~~~~~~~~~

C[n][o] = ((a0 + a1) + (a2 + a3)), where phase sum aφ reduces W[o][i] × X[n][i] over the features
i with i mod 4 = φ in increasing order, and a0 starts from the value at C when ACC is set.

Fully connected backward data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One command covers at most 16 output neurons (OUT + 1 ≤ 16). For each image n and input feature i
the 16 terms t_o = W[o][i] × E[n][o] (o = 0 to 15, o ≥ OUT + 1 skipped) are summed in the balanced
binary tree ((t0 + t1) + (t2 + t3)) + ..., level by level in index order. With ACC set the result is
the value at C plus the tree sum, otherwise the tree sum. More neurons are handled by further
commands with ACC set and FP32 output.

Outer product
~~~~~~~~~~~~~

C[o][i] (FP32) reduces s[n][o] × x[n][i] over the images n in increasing order, starting from the
value at C when ACC is set. A is s (IMG + 1 images of OUT + 1 values), B is x (images of IN + 1
values) and C is the FP32 matrix of OUT + 1 rows of IN + 1 values.

Vector operations
-----------------

A vector command works on maps of CH channels of H×W elements, read and written in their formats.
Element-wise results are computed in FP32 from FP32-widened inputs and rounded once to the output
format. Pad lanes of the output are written as +0. An element-wise command may write its output
over one of its inputs exactly (same address, format and shape). Any other overlap between a
command's output and one of its inputs makes every output word of the command unspecified, also
the words that overlap nothing, because the unit can read an input word after the output has
overwritten it.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Result
   * - 0x20
     - BIAS_ADD
     - C = A + B[c], B a vector of CH values
   * - 0x21
     - BIAS_GRAD
     - C[c] = B[c] + T[c], B and C vectors of CH values, T below
   * - 0x22
     - RELU
     - C = A if A > 0, else +0
   * - 0x23
     - RELU_BWD
     - C = A if B > 0, else +0
   * - 0x24
     - SIGMOID
     - C = s(A)
   * - 0x25
     - SIGMOID_BWD
     - C = A × (s(B) × (1 − s(B)))
   * - 0x26
     - MAXPOOL
     - 2×2 windows, stride 2: C = maximum, B receives the argmax mask
   * - 0x27
     - MAXPOOL_BWD
     - C (full size) = A (pooled) at the position given by mask B, +0 elsewhere
   * - 0x28
     - AVGPOOL
     - C = ((a00 + a01) + (a10 + a11)) × 0.25
   * - 0x29
     - AVGPOOL_BWD
     - C[y][x] = A[y div 2][x div 2] × 0.25
   * - 0x2A
     - MSE_GRAD
     - C = ((A − B) × IMM) × 2^e
   * - 0x2B
     - SCALE
     - C = A × IMM
   * - 0x2C
     - CVT
     - C = A in C's format
   * - 0x2D
     - ADD
     - C = A + B

A NaN input gives the canonical NaN except where a comparison selects +0 (RELU of a NaN gives the
canonical NaN, RELU_BWD with a NaN in B gives +0). In MSE_GRAD, e is the loss-scale exponent of the
open step, or the current exponent outside a step, and each operation of the formula rounds in the
order written. H and W give the full-size map of the pooling commands and must be even.

BIAS_GRAD reduces each channel of A as follows. The elements of channel c are numbered
j = 16·m + l, where m counts the channel's words in address order and l is the lane. Partial sum
p (0 to 31) reduces the elements with j mod 32 = p in increasing j, and T[c] combines the 32 partial
sums in a balanced binary tree over p, ((P0 + P1) + (P2 + P3)) + ..., level by level. For FP32 A
the words hold 8 lanes and j = 8·m + l.

Max pooling takes the first maximum in the window order (0,0), (0,1), (1,0), (1,1). The mask is a
RAW map of the pooled shape with one 16-bit lane per pooled element holding the window index 0 to 3.
A window that contains a NaN gives the canonical NaN with the index of its first NaN.

The sigmoid is a piecewise fifth-order polynomial over 32 segments of width 0.5 on \|x| < 16
(segment floor(2\|x|)), with the coefficients in the table below. On x = \|x| it evaluates
p = ((((c5·x + c4)·x + c3)·x + c2)·x + c1)·x + c0 with every operation rounded to FP32. For x < 0
the result is 1 − p as one FP32 addition (−0 counts as non-negative). Inputs with \|x| ≥ 16,
infinities included, give exactly 1 and +0. SIGMOID_BWD computes d = 1 − s, q = s × d and
C = A × q in that order.

Each row gives the lower bound of \|x| in its segment and the coefficients, as FP32 bit patterns.

=======  ===========  ==========  ==========  ==========  ==========  ==========  ==========
Segment  Lower bound  c0          c1          c2          c3          c4          c5
=======  ===========  ==========  ==========  ==========  ==========  ==========  ==========
0        0x00000000   0x3F000000  0x3E7FFFE9  0x36FF05C5  0xBCAB2AD4  0x395D4733  0x3AEBCA7A
1        0x3F000000   0x3F00055E  0x3E7F4AFF  0x3B1C17B6  0xBCCDA06A  0x3B860020  0x399BAD3F
2        0x3F800000   0x3F004C2F  0x3E79D8B1  0x3C54E961  0xBD12CB65  0x3C1D4038  0xBA5E8EF0
3        0x3FC00000   0x3F00344A  0x3E7A83BC  0x3C52FF14  0xBD148E54  0x3C226DD9  0xBA6FCF63
4        0x40000000   0x3EF92FAE  0x3E8EF9D8  0xBCAD9234  0xBC9F50FC  0x3BBC54BD  0xBA033AC7
5        0x40200000   0x3EE7EB9D  0x3EB17B09  0xBD99F96E  0x3B12503F  0x3AB581FD  0xB91BE081
6        0x40400000   0x3ED3BA1A  0x3ED35C62  0xBDF511C7  0x3C8CF297  0xBA95525C  0x37B6D803
7        0x40600000   0x3EC759A3  0x3EE54EE5  0xBE0F6045  0x3CBD666E  0xBB03099F  0x3896C3E9
8        0x40800000   0x3EC91427  0x3EE355D1  0xBE0D970D  0x3CBA3363  0xBB0035C0  0x3892D5CE
9        0x40900000   0x3ED91258  0x3ED1A840  0xBDFBE4E1  0x3C9E7F54  0xBACF5314  0x3860048A
10       0x40A00000   0x3EF3BCBA  0x3EB7037A  0xBDD14655  0x3C78C800  0xBA98B43E  0x3819FFDF
11       0x40B00000   0x3F0A380E  0x3E9944D1  0xBDA5F6D8  0x3C39B00F  0xBA55737E  0x37C8BA58
12       0x40C00000   0x3F1B8B47  0x3E78B881  0xBD7EB815  0x3C061D1C  0xBA1085E0  0x377E0069
13       0x40D00000   0x3F2C5D87  0x3E44E3B4  0xBD3ED071  0x3BBD68D1  0xB9BFCD1F  0x371DFC45
14       0x40E00000   0x3F3BC4D1  0x3E18CFE3  0xBD0C590B  0x3B839C60  0xB97B2BD5  0x36C28FC6
15       0x40F00000   0x3F494AAE  0x3DE9637B  0xBCCB80DB  0x3B34B60E  0xB922F410  0x366E2C33
16       0x41000000   0x3F54CA18  0x3DAFCF49  0xBC91D222  0x3AF5D2D0  0xB8D20C28  0x36114169
17       0x41080000   0x3F5E51F5  0x3D82E3C2  0xBC4EF02B  0x3AA5F263  0xB886B521  0x35B0CA79
18       0x41100000   0x3F660EB2  0x3D40E632  0xBC119B7A  0x3A5EA805  0xB82C1D96  0x3556E422
19       0x41180000   0x3F6C3AB4  0x3D0CD929  0xBBCB67EE  0x3A14942F  0xB7DB395F  0x35027F40
20       0x41200000   0x3F711412  0x3CCBFFD8  0xBB8D264B  0x39C55FFA  0xB78B3F82  0x349E6B00
21       0x41280000   0x3F74D67A  0x3C92A211  0xBB42BFF4  0x39828F43  0xB7307FE3  0x344041F9
22       0x41300000   0x3F77B7D7  0x3C515C4D  0xBB05A318  0x392C15E8  0xB6DF45CF  0x33E94882
23       0x41380000   0x3F79E6CA  0x3C14865F  0xBAB6830E  0x38E20F24  0xB68CF8DB  0x338D848E
24       0x41400000   0x3F7B8A71  0x3BD18271  0xBA782448  0x38940596  0xB631BAAE  0x332BAF72
25       0x41480000   0x3F7CC2BC  0x3B92F912  0xBA27FCC1  0x38414C78  0xB5DFBE76  0x32D046CF
26       0x41500000   0x3F7DA943  0x3B4D2C3B  0xB9E292C6  0x37FBC350  0xB58CA593  0x327CA928
27       0x41580000   0x3F7E522E  0x3B0E8996  0xB9983EC5  0x37A38D5D  0xB530995A  0x32193EFD
28       0x41600000   0x3F7ECD13  0x3AC53159  0xB94BEE3D  0x37540798  0xB4DD80EA  0x31B9E960
29       0x41680000   0x3F7F25ED  0x3A87D8BE  0xB908284C  0x3709269E  0xB48AC4BC  0x31618C5B
30       0x41700000   0x3F7F65D7  0x3A3A615A  0xB8B53580  0x36B100E4  0xB42D9E6C  0x3108C075
31       0x41780000   0x3F7F937B  0x39FEDA07  0xB8709200  0x366414D8  0xB3D9170B  0x30A5E359
=======  ===========  ==========  ==========  ==========  ==========  ==========  ==========

Steps, health and COMMIT
------------------------

STEP_BEGIN and COMMIT are barriers. Each waits for every older command to finish, and no younger
command starts before it finishes.

STEP_BEGIN opens a step. It clears the sticky health state (non-finite flag and count, overflow
flag, fault flag), applies any held loss-scale register writes, latches the loss-scale exponent e
for the step and increments STEP_COUNT. The pending-fault flag is kept, and if it is set the step is
faulted at once.

During a step every scratchpad word written by a DMA load or a compute command is screened in its
format (BF16, FP32 or RAW, where RAW is never screened). A value whose exponent field is all ones is
non-finite and counted. Every word write is screened and counted, so a word written twice counts
twice. The words written by the gradient-producing commands (CONV_BWD, CONV_WGRAD,
FC_BWD, OUTER, BIAS_GRAD, RELU_BWD, SIGMOID_BWD, MAXPOOL_BWD, AVGPOOL_BWD, MSE_GRAD) also set the
overflow flag for a finite value v with \|v|·2^−e ≥ 2^56, meaning an unbiased exponent of 56 + e or
more. A fault in the step sets the fault flag. The step is skipped if any of these flags is set
when COMMIT decides, and STEP_SKIPPED is raised, with the step number in SKIP_STEP, within 16 cycles
of the write or fault that first sets a flag (an error completion sets it when it takes effect, see
Error completions).

COMMIT closes the step in all cases and runs in this order:

1. If a flag is already set, or COMMIT was malformed or discarded, the step is skipped and COMMIT
   goes on at step 6.
2. Every table entry is read and checked. An entry whose ranges leave their regions, whose COUNT is
   zero, not a multiple of 16 or above 16384, or whose η is not finite, skips the step (cause TABLE)
   and COMMIT goes on at step 6.
3. Pass 1 reads every gradient in table order, address order and lane order. A gradient that is
   non-finite or has \|g|·2^−e ≥ 2^56 skips the step (cause GRAD_READ) and COMMIT goes on at step 6.
   Otherwise u = g × 2^−e and
   u × u are formed in FP32 and added into partial sum j mod 4, where j numbers the elements of the
   whole table from 0. The sum of squares is x = ((S0 + S1) + (S2 + S3)).
4. The decision is taken once, here. If any flag is set the step is skipped. A step skipped here
   still reports the norm of pass 1. Faults that arrive after this point do not change this step's
   outcome and set the pending-fault flag instead.
5. The norm and clip factor are computed (below) and pass 2 writes, for every element,
   W' = W + (k × g) and its BF16 copy, where k = −((η × clip) × 2^−e) is formed once per entry.
6. A skipped step sets e to max(e − 1, LS_MIN) and clears the clean counter. A committed step
   increments the clean counter, and when the counter reaches or passes LS_INTERVAL, e becomes
   min(e + 1, LS_MAX) and the counter clears.
7. The health record is written to memory, the health registers change in one cycle and STEP_DONE
   is raised.

A skipped step leaves every master word and BF16 copy bit-identical. The reciprocal square root
starts from a 128-entry seed table and runs three Newton iterations in FP32:

* x = +0 gives norm = +0 and clip = 1.
* Otherwise x = 2^E × m with 1 ≤ m < 2 (a subnormal x is first scaled by 2^64 and the result by
  2^32). The seed index is (E mod 2, the top 6 fraction bits of m). The seed value is the FP32
  value nearest 1/sqrt(v), with v = (1 + (f + 0.5)/64) × 2^(E mod 2) for fraction index f, scaled
  by 2^−(E − E mod 2)/2.
* With h = 0.5 × x, each iteration computes t = r × r, t = t × h, t = 1.5 − t, r = r × t.
* norm = x × r, q = c × r with c the CLIP register, and clip = q if q < 1, else 1.

The health record is 32 bytes at REC_BASE + 32 × (step mod 2^REC_LOG2): the step number, the norm
(FP32, +0 when pass 1 did not finish), the non-finite count, H_FLAGS and the ERR_CAUSE of the step's
first fault (0 if none), as five little-endian 32-bit words followed by 12 zero bytes. A failed
record write sets the pending-fault flag and records cause REC_WRITE. The health registers still
change and STEP_DONE is raised, and ERR_INDEX is the index of the COMMIT. The skip cause bits of
H_FLAGS are [8] non-finite, [9] overflow, [10] fault, [11] pending, [12] table, [13] gradient read.

Validation
----------

Every command is checked before it has any side effect. A malformed command has no effect on the
scratchpad, memory, the masters or the registers apart from the error record.

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - Rule
   * - 0x01
     - OPCODE
     - Opcode not in the command table
   * - 0x02
     - SPAD_EXTENT
     - An operand range leaves its region. DMA commands use the region of SPAD. Every operand of a
       compute command and the commit table must lie in the data region.
   * - 0x03
     - MEM_EXTENT
     - The memory range of a DMA command passes address 2^40 − 1
   * - 0x04
     - KERNEL
     - K > H + pt + pb or K > W + pl + pr
   * - 0x05
     - ALIGN
     - LOAD_CVT or STORE_CVT with the FP32 side not 64-byte aligned (MEM bit 0, MSTR1 bit 0 or
       MSTR2 bit 0 set)
   * - 0x06
     - MASTER_WRITE
     - A load into the master region while a step is open
   * - 0x07
     - FIELD
     - FMT = 3 on a load, LOAD_CVT with FMT other than BF16, a load into the master region with FMT
       other than FP32 or with LOAD_CVT, P > K − 1, an output map wider or taller than 64, FC_BWD
       with more than 16 neurons, FC_FWD or FC_BWD with ACC without FP32 output, a pooling command
       with odd H or W
   * - 0x08
     - STEP_NESTED
     - STEP_BEGIN while a step is open
   * - 0x09
     - COMMIT_NOSTEP
     - COMMIT while no step is open
   * - 0x0A
     - COMMIT_TABLE
     - A commit table entry fails its check (see Steps, health and COMMIT). ERR_INDEX is the index of
       the COMMIT, and the step is skipped. The failure itself sets skip cause [12] alone, and 0x0A is the
       record's first-fault cause unless an abort came first.

Whether a step is open is judged in program order, so the rules apply to the command stream as
written. Operand ranges are the hull of each operand from its first to its last word. A pooled
operand has ceil(H/2) rows of ceil(W/2) elements, also for odd H or W. A map with no rows or columns
has no range. A conflict between two rules reports the lowest code.

Errors and faults
-----------------

A fault is a malformed command, an error completion, a ring fetch error or an abort. Each records
ERR_INDEX and ERR_CAUSE and raises ERROR. A fault inside a step sets the fault flag, so the step is
skipped. After a malformed command, a ring fetch error or an abort, every later command up to and
including that step's COMMIT is discarded, and the COMMIT closes the step as a skip. Error
completions are imprecise and are described below. A malformed STEP_BEGIN inside a step is discarded
in the same way, without clearing the step's flags. A fault outside a step sets the pending-fault
flag, which faults every later step at its STEP_BEGIN until firmware clears it with CTRL.PEND_CLEAR.
A step faulted by the pending-fault flag records no error and discards nothing. Its commands run and
its COMMIT skips. The flag sets skip cause [11] of such a step and not [10]. Commands discarded
after a fault are not checked and record nothing.

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - Event
   * - 0x10, 0x11
     - AXI_SLVERR, AXI_DECERR
     - A load or store got SLVERR or DECERR. The DMA stops issuing bursts for the command, completes
       every outstanding transaction, drops error data and completes the command with the error.
       A command whose bursts get both responses records either cause. The words a failed load writes and the memory a failed store writes are unspecified. The
       engine keeps accepting commands.
   * - 0x12, 0x13
     - FETCH_SLVERR, FETCH_DECERR
     - A ring fetch got SLVERR or DECERR (see The command ring)
   * - 0x14
     - REC_WRITE
     - The health record write got an error response
   * - 0x18
     - ABORT
     - CTRL.ABORT was written. ERR_INDEX is the index of the next command to dispatch.

Error completions
~~~~~~~~~~~~~~~~~

An error completion is known, and takes effect, when the failing command completes, and the engine
keeps dispatching younger commands of the step until then, so that loads can overlap compute. The
DMA completes loads in ring order, and stores in ring order, each once its last response has arrived
and, for a load, the data of its OKAY beats is written. We therefore treat bus errors as imprecise,
as most DMA engines do. Each command between the failing load or store and the step's COMMIT may
have run in full or been discarded. The scratchpad words these commands write and the memory they
store to are unspecified. The COMMIT itself runs as usual and closes the step as a skip, so every
master word and BF16 copy stays bit-identical.

A command in that window can fault as well, because it is malformed or gets an error response of its
own. Its fault may be recorded before or after the error completion, so ERR_INDEX and ERR_CAUSE hold
either fault, and the first-fault cause of the step's health record may be the cause of either. The
non-finite count and the non-finite and overflow skip causes of the step count the results of the
commands that ran, so they are unspecified as well.

For example, take STEP_BEGIN at index 10, a LOAD at 11 that gets SLVERR, a RELU at 12, a malformed
command at 13 and the COMMIT at 14. The RELU output is unspecified. ERR_INDEX is 11 with ERR_CAUSE
0x10, or 13 with the cause of the malformed command, and the record holds either cause. The step is
skipped with the fault cause bit set.

Outside a step the same rule holds for the registers. ERR_INDEX and ERR_CAUSE are written when the
failing command completes, so a malformed command or another error completion behind the failing
load or store may be recorded before or after it, and the registers keep the fault recorded last.

Ordering
--------

Commands take effect as if they ran one at a time in ring order. The engine overlaps them only where
no result can tell. Error completions are the exception (see Errors and faults). A command does not start while an older unfinished command writes a scratchpad
word it reads or writes, or reads a word it writes, judged on operand hulls. A store finishes when
its last write response has arrived, and a load or compute command when its last scratchpad word is
written. A load does not read memory that an older unfinished store writes, and a store does not
write memory that an older unfinished load reads, so a store and a load of one memory address see
ring order.

The following meet on shared resources with the order free: scratchpad bank conflicts between units
(arbitrated round-robin, with no effect on results), AXI reads of different commands (IDs and
interleaving are free) and the order of bursts within one command.

Utilization
-----------

Utilization is PERF_MAC / (N² × PERF_CYC) over the measured interval. PERF_MAC counts, for every
array slot, the products whose row and column operands are both active (mode A), or whose row lane
and stationary operand are both active (mode B), so each term of the definitions in Array operations
that is not skipped counts exactly once. Padding taps, inactive lanes and idle slots count
as losses.
