// Quadrant-NPU error causes (ERR_CAUSE) and skip causes

// Every unit includes the whole file and uses a few constants of it
/* verilator lint_off UNUSEDPARAM */

localparam integer QN_CAUSE_W           = 8;

localparam [7:0] QN_CAUSE_NONE          = 8'h00;
localparam [7:0] QN_CAUSE_OPCODE        = 8'h01;
localparam [7:0] QN_CAUSE_SPAD_EXTENT   = 8'h02;
localparam [7:0] QN_CAUSE_MEM_EXTENT    = 8'h03;
localparam [7:0] QN_CAUSE_KERNEL        = 8'h04;
localparam [7:0] QN_CAUSE_ALIGN         = 8'h05;
localparam [7:0] QN_CAUSE_MASTER_WRITE  = 8'h06;
localparam [7:0] QN_CAUSE_FIELD         = 8'h07;
localparam [7:0] QN_CAUSE_STEP_NESTED   = 8'h08;
localparam [7:0] QN_CAUSE_COMMIT_NOSTEP = 8'h09;
localparam [7:0] QN_CAUSE_COMMIT_TABLE  = 8'h0A;
localparam [7:0] QN_CAUSE_AXI_SLVERR    = 8'h10;
localparam [7:0] QN_CAUSE_AXI_DECERR    = 8'h11;
localparam [7:0] QN_CAUSE_FETCH_SLVERR  = 8'h12;
localparam [7:0] QN_CAUSE_FETCH_DECERR  = 8'h13;
localparam [7:0] QN_CAUSE_REC_WRITE     = 8'h14;
localparam [7:0] QN_CAUSE_ABORT         = 8'h18;

// skip causes in the health record, one bit each
localparam integer QN_SKIP_NONFINITE    = 0;
localparam integer QN_SKIP_OVERFLOW     = 1;
localparam integer QN_SKIP_FAULT        = 2;
localparam integer QN_SKIP_PENDING      = 3;
localparam integer QN_SKIP_TABLE        = 4;
localparam integer QN_SKIP_GRAD_READ    = 5;
/* verilator lint_on UNUSEDPARAM */
