// Quadrant-NPU shared widths and sizes

// Every unit includes the whole file and uses a few constants of it
/* verilator lint_off UNUSEDPARAM */

// scratchpad
localparam integer QN_WORD_W        = 256;
localparam integer QN_SPAD_AW       = 13;
localparam integer QN_SPAD_WORDS    = 8192;
localparam integer QN_DATA_LAST     = 6143;
localparam integer QN_MASTER_FIRST  = 6144;
localparam integer QN_MASTER_LAST   = 8191;
localparam integer QN_BANKS         = 16;
localparam integer QN_BANK_AW       = 9;
localparam integer QN_SPAD_RD_LAT   = 4;

// scratchpad port map (read side and write side)
localparam integer QN_SPRD_PORTS    = 6;
localparam integer QN_SPRD_DMA      = 0;
localparam integer QN_SPRD_DIST_A0  = 1;
localparam integer QN_SPRD_DIST_A1  = 2;
localparam integer QN_SPRD_DIST_V0  = 3;
localparam integer QN_SPRD_DIST_V1  = 4;
localparam integer QN_SPRD_UPD      = 5;
localparam integer QN_SPWR_PORTS    = 4;
localparam integer QN_SPWR_DMA      = 0;
localparam integer QN_SPWR_WB_A0    = 1;
localparam integer QN_SPWR_WB_A1    = 2;
localparam integer QN_SPWR_WB_V     = 3;

// commands and ring
localparam integer QN_CMD_W         = 128;
localparam integer QN_TAG_W         = 3;
localparam integer QN_SB_ENTRIES    = 8;
localparam integer QN_CMDQ_DEPTH    = 32;
localparam integer QN_RING_IDX_W    = 16;

// AXI
localparam integer QN_AXI_AW        = 40;
localparam integer QN_AXI_DW        = 256;
localparam integer QN_AXI_IDW       = 6;
localparam integer QN_AXI_STRBW     = 32;
localparam integer QN_RD_SLOTS      = 32;
localparam integer QN_FETCH_ID      = 32;
localparam integer QN_WR_ID         = 0;
localparam integer QN_WR_OUTSTANDING = 16;
localparam integer QN_AXI_MAX_BEATS = 8;

// APB
localparam integer QN_APB_AW        = 12;
localparam integer QN_APB_DW        = 32;

// scratchpad word formats (screening)
localparam [1:0] QN_FMT_BF16        = 2'd0;
localparam [1:0] QN_FMT_FP32        = 2'd1;
localparam [1:0] QN_FMT_RAW         = 2'd2;

// numerics
localparam [31:0] QN_FP32_QNAN      = 32'h7FC0_0000;
localparam [15:0] QN_BF16_QNAN      = 16'h7FC0;
localparam integer QN_OVF_EXP       = 56;

// units for completion and scoreboard
localparam integer QN_UNIT_W        = 2;
localparam [1:0] QN_UNIT_DMA        = 2'd0;
localparam [1:0] QN_UNIT_ARR        = 2'd1;
localparam [1:0] QN_UNIT_VEC        = 2'd2;
localparam [1:0] QN_UNIT_UPD        = 2'd3;

// arithmetic pipeline latencies
localparam integer QN_BMUL_LAT      = 2;
localparam integer QN_FADD_LAT      = 4;
localparam integer QN_FMUL_LAT      = 5;
localparam integer QN_FANOUT_LAT    = 2;
localparam integer QN_PHASES        = 4;

// update unit values and health state
localparam integer QN_FP32_W        = 32;
localparam integer QN_BF16_W        = 16;
localparam integer QN_FP32_EXP_LSB  = 23;
localparam integer QN_FP32_EXP_W    = 8;
localparam integer QN_FP32_LANES    = QN_WORD_W / QN_FP32_W;
localparam integer QN_BF16_LANES    = QN_WORD_W / QN_BF16_W;
localparam integer QN_LS_EXP_W      = 8;
localparam integer QN_LS_CLEAN_W    = 16;
localparam integer QN_STEP_W        = 32;
localparam integer QN_NONFINITE_W   = 32;
localparam integer QN_REC_LOG2_W    = 4;
localparam integer QN_REC_SLOT_W    = 12;
localparam integer QN_REC_ERR_W     = 2;
localparam integer QN_REC_FIELD_W   = 32;
localparam integer QN_REC_OFFSET_W  = 5;
/* verilator lint_on UNUSEDPARAM */
