// Step record of the fully connected sequencer

// each side reads only some of the fields
/* verilator lint_off UNUSEDPARAM */

localparam integer FC_KIND_W = 2;
localparam integer FC_FEATURES_W = 5;
localparam integer FC_STAT_LANE_W = 4;
localparam integer FC_COUNT_W = 5;
localparam integer FC_WORDS_W = 2;
localparam integer FC_LANE_TILE_W = 2;
localparam integer FC_GROUPS_W = 3;
localparam integer FC_STRIDE_W = 8;

localparam integer FC_KIND = 0;
localparam integer FC_ARM = FC_KIND + FC_KIND_W;
localparam integer FC_STEP_LAST = FC_ARM + 1;
localparam integer FC_FINAL_WORD = FC_STEP_LAST + 1;
localparam integer FC_FEATURES = FC_FINAL_WORD + 1;
localparam integer FC_ROW_MASK = FC_FEATURES + FC_FEATURES_W;
localparam integer FC_COL_MASK = FC_ROW_MASK + N;
localparam integer FC_STAT_LANE = FC_COL_MASK + N;
localparam integer FC_ROW_COUNT = FC_STAT_LANE + FC_STAT_LANE_W;
localparam integer FC_COL_COUNT = FC_ROW_COUNT + FC_COUNT_W;
localparam integer FC_BASE = FC_COL_COUNT + FC_COUNT_W;
localparam integer FC_WORDS = FC_BASE + AW;
localparam integer FC_LANE_TILE = FC_WORDS + FC_WORDS_W;
localparam integer FC_COMPLETE = FC_LANE_TILE + FC_LANE_TILE_W;
localparam integer FC_FIRST = FC_COMPLETE + 1;
localparam integer FC_GROUPS = FC_FIRST + 1;
localparam integer FC_STRIDE = FC_GROUPS + FC_GROUPS_W;
localparam integer FC_COLUMN_LAST = FC_STRIDE + FC_STRIDE_W;
localparam integer FC_WIDTH = FC_COLUMN_LAST + 1;

// record kinds
localparam [FC_KIND_W-1:0] FC_KIND_FWD = 2'd0;
localparam [FC_KIND_W-1:0] FC_KIND_BWD = 2'd1;
localparam [FC_KIND_W-1:0] FC_KIND_STAT = 2'd2;
localparam [FC_KIND_W-1:0] FC_KIND_DISCARD = 2'd3;

// return destinations of port 1
localparam integer FC_DEST_W = 2;
localparam [FC_DEST_W-1:0] FC_DEST_COL = 2'd0;
localparam [FC_DEST_W-1:0] FC_DEST_PRE = 2'd1;
localparam [FC_DEST_W-1:0] FC_DEST_WORD = 2'd2;
/* verilator lint_on UNUSEDPARAM */
