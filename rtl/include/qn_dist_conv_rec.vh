// Staging ring and return tag of the convolution row fetcher

// each side reads only some of the fields
/* verilator lint_off UNUSEDPARAM */

localparam integer CONV_STAGES = 3;
localparam integer CONV_BUF_W = (CONV_STAGES > 1) ? $clog2(CONV_STAGES) : 1;
localparam integer CONV_KIND_W = 2;

// return tag fields
localparam integer CONV_KIND = 0;
localparam integer CONV_BUF = CONV_KIND + CONV_KIND_W;
localparam integer CONV_PHASE = CONV_BUF + CONV_BUF_W;
localparam integer CONV_WORD = CONV_PHASE + 2;
localparam integer CONV_LAST_WORD = CONV_WORD + 2;
localparam integer CONV_ROW = CONV_LAST_WORD + 1;
localparam integer CONV_TAG_W = CONV_ROW + 4;

// return kinds
localparam [CONV_KIND_W-1:0] CONV_KIND_PRE = 2'd0;
localparam [CONV_KIND_W-1:0] CONV_KIND_ROW = 2'd1;
localparam [CONV_KIND_W-1:0] CONV_KIND_KERNEL = 2'd2;
localparam [CONV_KIND_W-1:0] CONV_KIND_TRANS = 2'd3;
/* verilator lint_on UNUSEDPARAM */
