// Block record of the weight-gradient sequencer

// every unit reads a few of the fields
/* verilator lint_off UNUSEDPARAM */

localparam integer R_FMASK = 0;
localparam integer R_TAIL = R_FMASK + 4 * N;
localparam integer R_TAIL_OFF = R_TAIL + 1;
localparam integer R_SLOTS = R_TAIL_OFF + 4;
localparam integer R_SPLIT = R_SLOTS + 7;
localparam integer R_ROWS = R_SPLIT + 1;
localparam integer R_DISCARD = R_ROWS + 5;
localparam integer R_ARM = R_DISCARD + 1;
localparam integer R_LAST = R_ARM + 1;
localparam integer R_CBASE = R_LAST + 1;
localparam integer R_TILE = R_CBASE + AW;
localparam integer R_COMPLETE = R_TILE + 2;
localparam integer R_KX0 = R_COMPLETE + 1;
localparam integer R_AROW = R_KX0 + 4;
localparam integer R_IY0 = R_AROW + AW;
localparam integer R_EBASE = R_IY0 + 8;
localparam integer R_KY0 = R_EBASE + AW;
localparam integer R_STREAM_LAST = R_KY0 + 4;
localparam integer R_WIDTH = R_STREAM_LAST + 1;
/* verilator lint_on UNUSEDPARAM */
