// Block record and counter widths of the weight-gradient sequencer

// every unit reads a few of the fields
/* verilator lint_off UNUSEDPARAM */

localparam integer WG_DIM_W = 7;
localparam integer WG_KERNEL_W = 5;
localparam integer WG_TAP_W = 4;
localparam integer WG_PAD_W = 3;
localparam integer WG_WORD_W = 3;
localparam integer WG_IY_W = 8;
localparam integer WG_ROWS_W = 5;
localparam integer WG_TILE_W = 2;
localparam integer WG_COUT_TILE_W = 3;
localparam integer WG_SQUARE_W = 9;
localparam integer WG_TILE_SLOTS_W = 15;
localparam integer WG_KIND_W = 2;
localparam integer WG_PHASES_W = 3;

localparam integer WG_FEED_MASK = 0;
localparam integer WG_TAIL = WG_FEED_MASK + 4 * N;
localparam integer WG_TAIL_OFFSET = WG_TAIL + 1;
localparam integer WG_SLOTS = WG_TAIL_OFFSET + WG_TAP_W;
localparam integer WG_SPLIT = WG_SLOTS + WG_DIM_W;
localparam integer WG_ROWS = WG_SPLIT + 1;
localparam integer WG_DISCARD = WG_ROWS + WG_ROWS_W;
localparam integer WG_ARM = WG_DISCARD + 1;
localparam integer WG_LAST = WG_ARM + 1;
localparam integer WG_GRAD_BASE = WG_LAST + 1;
localparam integer WG_ROW_TILE = WG_GRAD_BASE + AW;
localparam integer WG_COMPLETE = WG_ROW_TILE + WG_TILE_W;
localparam integer WG_KX_FIRST = WG_COMPLETE + 1;
localparam integer WG_INPUT_ROW = WG_KX_FIRST + WG_TAP_W;
localparam integer WG_IY_FIRST = WG_INPUT_ROW + AW;
localparam integer WG_ERROR_BASE = WG_IY_FIRST + WG_IY_W;
localparam integer WG_KY_FIRST = WG_ERROR_BASE + AW;
localparam integer WG_STREAM_LAST = WG_KY_FIRST + WG_TAP_W;
localparam integer WG_WIDTH = WG_STREAM_LAST + 1;
/* verilator lint_on UNUSEDPARAM */
