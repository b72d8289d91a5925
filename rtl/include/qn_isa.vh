// Quadrant-NPU command encoding (128-bit commands, bit 0 is bit 0 of the first byte)

// Every unit includes the whole file and uses a few constants of it
/* verilator lint_off UNUSEDPARAM */

// opcodes
localparam [7:0] QN_OP_NOP          = 8'h00;
localparam [7:0] QN_OP_LOAD         = 8'h01;
localparam [7:0] QN_OP_LOAD_CVT     = 8'h02;
localparam [7:0] QN_OP_STORE        = 8'h03;
localparam [7:0] QN_OP_STORE_CVT    = 8'h04;
localparam [7:0] QN_OP_CONV_FWD     = 8'h10;
localparam [7:0] QN_OP_CONV_BWD     = 8'h11;
localparam [7:0] QN_OP_CONV_WGRAD   = 8'h12;
localparam [7:0] QN_OP_FC_FWD       = 8'h18;
localparam [7:0] QN_OP_FC_BWD       = 8'h19;
localparam [7:0] QN_OP_OUTER        = 8'h1A;
localparam [7:0] QN_OP_BIAS_ADD     = 8'h20;
localparam [7:0] QN_OP_BIAS_GRAD    = 8'h21;
localparam [7:0] QN_OP_RELU         = 8'h22;
localparam [7:0] QN_OP_RELU_BWD     = 8'h23;
localparam [7:0] QN_OP_SIGMOID      = 8'h24;
localparam [7:0] QN_OP_SIGMOID_BWD  = 8'h25;
localparam [7:0] QN_OP_MAXPOOL      = 8'h26;
localparam [7:0] QN_OP_MAXPOOL_BWD  = 8'h27;
localparam [7:0] QN_OP_AVGPOOL      = 8'h28;
localparam [7:0] QN_OP_AVGPOOL_BWD  = 8'h29;
localparam [7:0] QN_OP_MSE_GRAD     = 8'h2A;
localparam [7:0] QN_OP_SCALE        = 8'h2B;
localparam [7:0] QN_OP_CVT          = 8'h2C;
localparam [7:0] QN_OP_ADD          = 8'h2D;
localparam [7:0] QN_OP_STEP_BEGIN   = 8'h30;
localparam [7:0] QN_OP_COMMIT       = 8'h31;

// common
localparam integer QN_F_OP_LSB      = 0;
localparam integer QN_F_OP_W        = 8;

// DMA transfers
localparam integer QN_F_DMA_FMT_LSB     = 8;
localparam integer QN_F_DMA_FMT_W       = 2;
localparam integer QN_F_DMA_LEN0_LSB    = 10;
localparam integer QN_F_DMA_LEN0_W      = 6;
localparam integer QN_F_DMA_SPAD_LSB    = 16;
localparam integer QN_F_DMA_MEM_LSB     = 32;
localparam integer QN_F_DMA_MEM_W       = 35;
localparam integer QN_F_DMA_LEN1_LSB    = 67;
localparam integer QN_F_DMA_LEN1_W      = 6;
localparam integer QN_F_DMA_LEN2_LSB    = 73;
localparam integer QN_F_DMA_LEN2_W      = 6;
localparam integer QN_F_DMA_MSTR1_LSB   = 79;
localparam integer QN_F_DMA_MSTR1_W     = 16;
localparam integer QN_F_DMA_MSTR2_LSB   = 95;
localparam integer QN_F_DMA_MSTR2_W     = 16;
localparam integer QN_F_DMA_SSTR1_LSB   = 111;
localparam integer QN_F_DMA_SSTR1_W     = 8;
localparam integer QN_F_DMA_SSTR2_LSB   = 119;
localparam integer QN_F_DMA_SSTR2_W     = 9;

// array commands (convolution, fully connected, outer product)
localparam integer QN_F_ARR_EDGE_LSB    = 8;
localparam integer QN_F_ARR_EDGE_W      = 4;
localparam integer QN_F_ARR_PAD_LSB     = 12;
localparam integer QN_F_ARR_PAD_W       = 3;
localparam integer QN_F_ARR_FP32        = 15;
localparam integer QN_F_ARR_A_LSB       = 16;
localparam integer QN_F_ARR_B_LSB       = 29;
localparam integer QN_F_ARR_C_LSB       = 42;
localparam integer QN_F_ARR_ACC         = 55;
localparam integer QN_F_CONV_CIN_LSB    = 56;
localparam integer QN_F_CONV_CIN_W      = 6;
localparam integer QN_F_CONV_COUT_LSB   = 62;
localparam integer QN_F_CONV_COUT_W     = 6;
localparam integer QN_F_CONV_H_LSB      = 68;
localparam integer QN_F_CONV_H_W        = 6;
localparam integer QN_F_CONV_W_LSB      = 74;
localparam integer QN_F_CONV_W_W        = 6;
localparam integer QN_F_CONV_K_LSB      = 80;
localparam integer QN_F_CONV_K_W        = 4;
localparam integer QN_F_FC_IMG_LSB      = 56;
localparam integer QN_F_FC_IMG_W        = 4;
localparam integer QN_F_FC_IN_LSB       = 60;
localparam integer QN_F_FC_IN_W         = 10;
localparam integer QN_F_FC_OUT_LSB      = 70;
localparam integer QN_F_FC_OUT_W        = 10;

// edge bits of QN_F_ARR_EDGE
localparam integer QN_EDGE_TOP          = 0;
localparam integer QN_EDGE_BOTTOM       = 1;
localparam integer QN_EDGE_LEFT         = 2;
localparam integer QN_EDGE_RIGHT        = 3;

// vector commands
localparam integer QN_F_VEC_A_FP32      = 8;
localparam integer QN_F_VEC_B_FP32      = 9;
localparam integer QN_F_VEC_C_FP32      = 10;
localparam integer QN_F_VEC_A_LSB       = 16;
localparam integer QN_F_VEC_B_LSB       = 29;
localparam integer QN_F_VEC_C_LSB       = 42;
localparam integer QN_F_VEC_CH_LSB      = 56;
localparam integer QN_F_VEC_CH_W        = 8;
localparam integer QN_F_VEC_H_LSB       = 64;
localparam integer QN_F_VEC_H_W         = 6;
localparam integer QN_F_VEC_W_LSB       = 70;
localparam integer QN_F_VEC_W_W         = 6;
localparam integer QN_F_VEC_IMM_LSB     = 96;
localparam integer QN_F_VEC_IMM_W       = 32;

// COMMIT and its table entries
localparam integer QN_F_COMMIT_TAB_LSB  = 16;
localparam integer QN_F_COMMIT_CNT_LSB  = 32;
localparam integer QN_F_COMMIT_CNT_W    = 8;
localparam integer QN_F_TAB_GRAD_LSB    = 0;
localparam integer QN_F_TAB_MASTER_LSB  = 16;
localparam integer QN_F_TAB_COPY_LSB    = 32;
localparam integer QN_F_TAB_COUNT_LSB   = 64;
localparam integer QN_F_TAB_COUNT_W     = 15;
localparam integer QN_F_TAB_ETA_LSB     = 96;
localparam integer QN_F_TAB_ETA_W       = 32;
/* verilator lint_on UNUSEDPARAM */
