// Quadrant-NPU APB register offsets and fields

// Every unit includes the whole file and uses a few constants of it
/* verilator lint_off UNUSEDPARAM */

localparam [11:0] QN_REG_ID             = 12'h000;
localparam [11:0] QN_REG_CTRL           = 12'h004;
localparam [11:0] QN_REG_STATUS         = 12'h008;
localparam [11:0] QN_REG_RING_BASE_LO   = 12'h010;
localparam [11:0] QN_REG_RING_BASE_HI   = 12'h014;
localparam [11:0] QN_REG_RING_LOG2      = 12'h018;
localparam [11:0] QN_REG_RING_HEAD      = 12'h01C;
localparam [11:0] QN_REG_RING_TAIL      = 12'h020;
localparam [11:0] QN_REG_ERR_INDEX      = 12'h024;
localparam [11:0] QN_REG_ERR_CAUSE      = 12'h028;
localparam [11:0] QN_REG_IRQ_STATUS     = 12'h030;
localparam [11:0] QN_REG_IRQ_ENABLE     = 12'h034;
localparam [11:0] QN_REG_LS_EXP         = 12'h040;
localparam [11:0] QN_REG_LS_MIN         = 12'h044;
localparam [11:0] QN_REG_LS_MAX         = 12'h048;
localparam [11:0] QN_REG_LS_INTERVAL    = 12'h04C;
localparam [11:0] QN_REG_LS_CLEAN       = 12'h050;
localparam [11:0] QN_REG_CLIP           = 12'h054;
localparam [11:0] QN_REG_REC_BASE_LO    = 12'h058;
localparam [11:0] QN_REG_REC_BASE_HI    = 12'h05C;
localparam [11:0] QN_REG_REC_LOG2       = 12'h060;
localparam [11:0] QN_REG_STEP_COUNT     = 12'h064;
localparam [11:0] QN_REG_SKIP_STEP      = 12'h068;
localparam [11:0] QN_REG_H_STEP         = 12'h070;
localparam [11:0] QN_REG_H_NORM         = 12'h074;
localparam [11:0] QN_REG_H_NONFINITE    = 12'h078;
localparam [11:0] QN_REG_H_FLAGS        = 12'h07C;
localparam [11:0] QN_REG_PERF_CTRL      = 12'h080;
localparam [11:0] QN_REG_PERF_CYC_LO    = 12'h084;
localparam [11:0] QN_REG_PERF_CYC_HI    = 12'h088;
localparam [11:0] QN_REG_PERF_BUSY_LO   = 12'h08C;
localparam [11:0] QN_REG_PERF_BUSY_HI   = 12'h090;
localparam [11:0] QN_REG_PERF_MAC_LO    = 12'h094;
localparam [11:0] QN_REG_PERF_MAC_HI    = 12'h098;

localparam [31:0] QN_ID_VALUE           = 32'h514E_0100;

// CTRL bits
localparam integer QN_CTRL_ENABLE       = 0;
localparam integer QN_CTRL_ABORT        = 1;
localparam integer QN_CTRL_SOFT_RESET   = 2;
localparam integer QN_CTRL_HALT_CLEAR   = 3;
localparam integer QN_CTRL_PEND_CLEAR   = 4;

// STATUS bits
localparam integer QN_STAT_BUSY         = 0;
localparam integer QN_STAT_IN_STEP      = 1;
localparam integer QN_STAT_HALTED       = 2;
localparam integer QN_STAT_SOFT_RESET   = 3;
localparam integer QN_STAT_PENDING      = 4;
localparam integer QN_STAT_STEP_FAULTED = 5;
localparam integer QN_STAT_COMMITTING   = 6;

// interrupt causes
localparam integer QN_IRQ_W             = 6;
localparam integer QN_IRQ_STEP_DONE     = 0;
localparam integer QN_IRQ_STEP_SKIPPED  = 1;
localparam integer QN_IRQ_ERROR         = 2;
localparam integer QN_IRQ_FETCH_HALT    = 3;
localparam integer QN_IRQ_IDLE          = 4;
localparam integer QN_IRQ_SOFT_RESET    = 5;

// reset values
localparam [7:0]  QN_LS_EXP_RESET       = 8'd16;
localparam [7:0]  QN_LS_MIN_RESET       = 8'd0;
localparam [7:0]  QN_LS_MAX_RESET       = 8'd24;
localparam [15:0] QN_LS_INTERVAL_RESET  = 16'd1000;
localparam [31:0] QN_CLIP_RESET         = 32'h7F80_0000;
localparam [4:0]  QN_RING_LOG2_RESET    = 5'd4;

// H_FLAGS fields
localparam integer QN_HF_SKIPPED        = 0;
localparam integer QN_HF_CAUSE_LSB      = 8;
localparam integer QN_HF_CAUSE_W        = 6;
localparam integer QN_HF_EXP_LSB        = 16;
localparam integer QN_HF_NEXT_EXP_LSB   = 24;
/* verilator lint_on UNUSEDPARAM */
