// Quadrant-NPU command processor widths and fields, included after qn_params.vh and qn_isa.vh

// Every module of the command processor includes the whole file and uses a few constants of it
/* verilator lint_off UNUSEDPARAM */

// queue entry
localparam integer QN_CMDQ_DECERR       = 0;
localparam integer QN_CMDQ_MARKER       = 1;
localparam integer QN_CMDQ_INDEX_LSB    = 2;
localparam integer QN_CMDQ_CMD_LSB      = QN_CMDQ_INDEX_LSB + QN_RING_IDX_W;
localparam integer QN_CMDQ_ENTRY_W      = QN_CMDQ_CMD_LSB + QN_CMD_W;
localparam integer QN_CMDQ_COUNT_W      = $clog2(QN_CMDQ_DEPTH + 1);
localparam integer QN_CMDQ_PUSH_W       = 2;

// lanes of a scratchpad word
localparam integer QN_FP32_LANES_LOG2   = 3;
localparam integer QN_BF16_LANES_LOG2   = 4;

// operand hulls, the first two read and the last two written
localparam integer QN_HULLS             = 4;
localparam integer QN_HULL_IN_A         = 0;
localparam integer QN_HULL_IN_B         = 1;
localparam integer QN_HULL_OUT_C        = 2;
localparam integer QN_HULL_OUT_D        = 3;
localparam integer QN_HULL_FIRST_WRITE  = QN_HULL_OUT_C;
localparam integer QN_HULLS_W           = QN_HULLS * QN_SPAD_AW;

// Operand words are a*b*c*d. Each factor is as wide as its largest use: output neurons,
// input features in FP32 words and the kernel size twice.
localparam integer QN_FACTOR_A_W        = QN_F_FC_OUT_W + 1;
localparam integer QN_FACTOR_B_W        = QN_F_FC_IN_W - QN_FP32_LANES_LOG2 + 1;
localparam integer QN_FACTOR_C_W        = QN_F_CONV_K_W + 1;
localparam integer QN_FACTOR_D_W        = QN_F_CONV_K_W + 1;
/* verilator lint_on UNUSEDPARAM */
