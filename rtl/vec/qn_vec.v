// The vector unit runs a group of 16 elements through eight FP32 lanes in two cycles, low half
// first, and keeps no copy of the group because the sequencer holds it until the second cycle.
// Element-wise groups enter the lane chains at once, pooling groups after a pre-adder and sigmoid
// groups after a Horner loop. A group only starts when its chain passes come after every pass
// already scheduled and the output FIFO has room for every word it will write, so nothing stalls
// once started. BIAS_GRAD groups accumulate in the lanes and each finished channel is reduced by
// qn_vec_tree while the next one accumulates.
module qn_vec (
    clk,
    rst_n,
    vseq_vec_valid,
    vec_vseq_ready,
    vseq_vec_op,
    vseq_vec_tag,
    vseq_vec_imm,
    vseq_vec_a,
    vseq_vec_b,
    vseq_vec_act,
    vseq_vec_c_addr,
    vseq_vec_c_fp32,
    vseq_vec_c_lane,
    vseq_vec_sum_base,
    vseq_vec_group_first,
    vseq_vec_group_last,
    vseq_vec_cmd_last,
    upd_vec_ls_exp,
    vec_wb_valid,
    wb_vec_ready,
    vec_wb_addr,
    vec_wb_data,
    vec_wb_fmt,
    vec_wb_grad,
    vec_wb_last,
    vec_wb_tag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  `include "qn_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = QN_SPAD_AW;
  localparam integer WW = QN_WORD_W;
  localparam integer LANES = 8;
  localparam integer FP32_W = 32;
  localparam integer QUADS = 4;

  // cycle after a chain pass at which a lane sees each step
  localparam integer MUL1_AT = 1 + QN_FADD_LAT;
  localparam integer MUL2_AT = MUL1_AT + QN_FMUL_LAT;
  localparam integer DONE_AT = MUL2_AT + QN_FMUL_LAT;
  localparam integer SNAP_AT = MUL1_AT + 1;

  // The output FIFO is sized from the chain latency, because its reservations cover every word
  // in flight and two-word FP32 groups would otherwise stall the issue.
  localparam integer OUT_DEPTH = DONE_AT + 5;
  localparam integer RESERVE_W = $clog2(OUT_DEPTH + 1);
  localparam integer GROUP_WORDS_MAX = 2;
  localparam [31:0] RESERVE_LIMIT_U = OUT_DEPTH - GROUP_WORDS_MAX;
  localparam [RESERVE_W-1:0] RESERVE_LIMIT = RESERVE_LIMIT_U[RESERVE_W-1:0];

  // cycle after a group start at which pooling and the sigmoid reach the chain
  localparam integer POOL_AT = 2 + QN_FADD_LAT;
  localparam integer LOOP = QN_FMUL_LAT + QN_FADD_LAT;
  localparam integer SIG_ENTRY = 2;
  localparam integer SIG_TRIPS = 6;
  localparam integer TRIP_W = 3;
  localparam [TRIP_W-1:0] SIG_EXIT = SIG_TRIPS[TRIP_W-1:0];
  localparam [TRIP_W-1:0] TRIP_FIRST = 0;
  localparam [TRIP_W-1:0] TRIP_ONE = 1;
  localparam integer SIG_AT = SIG_ENTRY + SIG_TRIPS * LOOP;
  localparam integer WAIT_W = 6;
  localparam [WAIT_W-1:0] POOL_FIRST = POOL_AT[WAIT_W-1:0];
  localparam [WAIT_W-1:0] SIG_FIRST = SIG_AT[WAIT_W-1:0];

  localparam [31:0] FP32_ONE = 32'h3F80_0000;
  localparam [31:0] FP32_QUARTER = 32'h3E80_0000;
  localparam [31:0] NEG_ZERO = 32'h8000_0000;
  localparam [QN_LS_EXP_W-1:0] EXP_BIAS = 127;
  localparam integer WORDS_W = 2;
  localparam [WORDS_W-1:0] WORDS_ONE = 1;
  localparam [WORDS_W-1:0] WORDS_TWO = 2;
  localparam integer LANE_INDEX_W = $clog2(LANES);
  localparam integer C_LANE_W = LANE_INDEX_W + 1;
  localparam [31:0] FP32_LANE_LAST_U = LANES - 1;
  localparam [31:0] BF16_LANE_LAST_U = 2 * LANES - 1;
  localparam [LANE_INDEX_W-1:0] FP32_LANE_LAST = FP32_LANE_LAST_U[LANE_INDEX_W-1:0];
  localparam [C_LANE_W-1:0] BF16_LANE_LAST = BF16_LANE_LAST_U[C_LANE_W-1:0];

  // first multiplier operand
  localparam [1:0] MUL1_ONE = 2'd0;
  localparam [1:0] MUL1_IMM = 2'd1;
  localparam [1:0] MUL1_QUARTER = 2'd2;
  localparam integer QUAD_W = $clog2(QUADS);
  localparam integer FMT_W = 2;

  input wire clk;
  input wire rst_n;
  input wire vseq_vec_valid;
  output wire vec_vseq_ready;
  input wire [QN_F_OP_W-1:0] vseq_vec_op;
  input wire [QN_TAG_W-1:0] vseq_vec_tag;
  input wire [FP32_W-1:0] vseq_vec_imm;
  input wire [2*WW-1:0] vseq_vec_a;
  input wire [2*WW-1:0] vseq_vec_b;
  input wire [QN_BF16_LANES-1:0] vseq_vec_act;
  input wire [AW-1:0] vseq_vec_c_addr;
  input wire vseq_vec_c_fp32;
  input wire [C_LANE_W-1:0] vseq_vec_c_lane;
  input wire [QUAD_W-1:0] vseq_vec_sum_base;
  input wire vseq_vec_group_first;
  input wire vseq_vec_group_last;
  input wire vseq_vec_cmd_last;
  input wire [QN_LS_EXP_W-1:0] upd_vec_ls_exp;
  output wire vec_wb_valid;
  input wire wb_vec_ready;
  output wire [AW-1:0] vec_wb_addr;
  output wire [WW-1:0] vec_wb_data;
  output wire [FMT_W-1:0] vec_wb_fmt;
  output wire vec_wb_grad;
  output wire vec_wb_last;
  output wire [QN_TAG_W-1:0] vec_wb_tag;

  // Operation classes
  wire op_acc = (vseq_vec_op == QN_OP_BIAS_GRAD);
  wire op_sum = (vseq_vec_op == QN_OP_BIAS_ADD) || (vseq_vec_op == QN_OP_ADD);
  wire op_diff = (vseq_vec_op == QN_OP_MSE_GRAD);
  wire op_relu = (vseq_vec_op == QN_OP_RELU);
  wire op_relu_bwd = (vseq_vec_op == QN_OP_RELU_BWD) || (vseq_vec_op == QN_OP_MAXPOOL_BWD);
  wire op_imm = (vseq_vec_op == QN_OP_SCALE) || (vseq_vec_op == QN_OP_MSE_GRAD);
  wire op_quarter = (vseq_vec_op == QN_OP_AVGPOOL_BWD);
  wire op_sig = (vseq_vec_op == QN_OP_SIGMOID) || (vseq_vec_op == QN_OP_SIGMOID_BWD);
  wire op_sig_bwd = (vseq_vec_op == QN_OP_SIGMOID_BWD);
  wire op_pool = (vseq_vec_op == QN_OP_MAXPOOL) || (vseq_vec_op == QN_OP_AVGPOOL);
  wire op_max = (vseq_vec_op == QN_OP_MAXPOOL);
  wire op_direct = !op_pool && !op_sig;
  wire op_grad = (vseq_vec_op == QN_OP_BIAS_GRAD) || (vseq_vec_op == QN_OP_RELU_BWD) ||
      (vseq_vec_op == QN_OP_MSE_GRAD) || (vseq_vec_op == QN_OP_SIGMOID_BWD) ||
      (vseq_vec_op == QN_OP_MAXPOOL_BWD) || (vseq_vec_op == QN_OP_AVGPOOL_BWD);

  // Pooling groups carry eight pooled outputs. c_lane[3] places them in the upper half of their
  // output word, group_last marks the group that completes the word and imm holds the mask
  // address of MAXPOOL.
  wire pool_upper = vseq_vec_c_lane[3];
  wire pool_complete = vseq_vec_group_last;
  reg [LANES-1:0] pool_act;
  integer pair;
  always @(*) begin
    for (pair = 0; pair < LANES; pair = pair + 1) pool_act[pair] = vseq_vec_act[2*pair];
  end

  // Issue
  reg half;
  reg [RESERVE_W-1:0] out_reserved;
  reg tree_wait;
  reg [WAIT_W-1:0] chain_wait;
  reg [LOOP-1:0] ring_busy;
  reg [TRIP_W-1:0] ring_trip[0:LOOP-1];
  wire tree_busy;
  wire out_pop;

  wire tree_block = tree_wait || tree_busy;
  wire lane_full = vseq_vec_c_fp32 ? (vseq_vec_c_lane[LANE_INDEX_W-1:0] == FP32_LANE_LAST) :
      (vseq_vec_c_lane == BF16_LANE_LAST);
  wire acc_emit = vseq_vec_group_last && (lane_full || vseq_vec_cmd_last);
  wire wide = vseq_vec_act[LANES];
  wire [WORDS_W-1:0] pool_words = (vseq_vec_c_fp32 ? WORDS_ONE : {1'b0, pool_complete}) +
      {1'b0, op_max && pool_complete};
  wire [WORDS_W-1:0] element_words = (vseq_vec_c_fp32 && wide) ? WORDS_TWO : WORDS_ONE;
  wire [WORDS_W-1:0] group_words = op_acc ? {1'b0, acc_emit} :
      (op_pool ? pool_words : element_words);

  // A group may only start if its chain passes come after every pass already scheduled.
  wire [WAIT_W-1:0] first_at = op_sig ? SIG_FIRST : (op_pool ? POOL_FIRST : {WAIT_W{1'b0}});
  wire order_ok = (first_at >= chain_wait);
  // a slot is free for a new element if empty or leaving the loop when the element arrives
  wire loop_free = (!ring_busy[SIG_ENTRY] || (ring_trip[SIG_ENTRY] == SIG_EXIT)) &&
      (!ring_busy[SIG_ENTRY+1] || (ring_trip[SIG_ENTRY+1] == SIG_EXIT));
  wire start = vseq_vec_valid && !half && (out_reserved <= RESERVE_LIMIT) &&
      !(tree_block && (!op_acc || vseq_vec_group_last)) && order_ok && (!op_sig || loop_free);
  wire issue = start || half;
  wire [LANES-1:0] act_half = half ? vseq_vec_act[2*LANES-1:LANES] : vseq_vec_act[LANES-1:0];

  assign vec_vseq_ready = half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half <= 1'b0;
      out_reserved <= {RESERVE_W{1'b0}};
      chain_wait <= {WAIT_W{1'b0}};
    end else begin
      half <= start;
      out_reserved <= out_reserved +
          (start ? {{(RESERVE_W - WORDS_W) {1'b0}}, group_words} : {RESERVE_W{1'b0}}) -
          {{(RESERVE_W - 1) {1'b0}}, out_pop};
      if (start) chain_wait <= first_at + 1'b1;
      else if (chain_wait != {WAIT_W{1'b0}}) chain_wait <= chain_wait - 1'b1;
    end
  end

  // Sigmoid loop slots
  localparam integer SD_W = 1 + 1 + 1 + 1 + 1 + 1 + LANES + AW + QN_TAG_W;

  reg [SD_W-1:0] ring_desc[0:LOOP-1];

  wire [SD_W-1:0] sig_desc_in = {
    half,
    wide,
    vseq_vec_c_fp32,
    vseq_vec_cmd_last,
    op_grad,
    op_sig_bwd,
    act_half,
    vseq_vec_c_addr,
    vseq_vec_tag
  };

  // Elements take their slot at the multiplier input, SIG_ENTRY cycles after issue, so a slot
  // can be taken again in the cycle its element leaves the loop.
  reg [SIG_ENTRY:1] enter_valid;
  reg [SD_W-1:0] enter_desc[1:SIG_ENTRY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) enter_valid <= {SIG_ENTRY{1'b0}};
    else enter_valid <= {enter_valid[SIG_ENTRY-1:1], issue && op_sig};
  end

  integer enter_stage;

  always @(posedge clk) begin
    enter_desc[1] <= sig_desc_in;
    for (enter_stage = 2; enter_stage <= SIG_ENTRY; enter_stage = enter_stage + 1)
    enter_desc[enter_stage] <= enter_desc[enter_stage-1];
  end

  wire loop_enter = enter_valid[SIG_ENTRY];
  wire sig_pass = ring_busy[0] && (ring_trip[0] == SIG_EXIT);
  wire loop_busy = ring_busy[0] && !sig_pass;
  wire [TRIP_W-1:0] loop_trip = loop_enter ? TRIP_FIRST : ring_trip[0];
  wire [SD_W-1:0] sig_desc = ring_desc[0];
  wire sig_half = sig_desc[SD_W-1];
  wire sig_wide = sig_desc[SD_W-2];
  wire sig_fp32 = sig_desc[SD_W-3];
  wire sig_last = sig_desc[SD_W-4];
  wire sig_grad = sig_desc[SD_W-5];
  wire sig_bwd = sig_desc[SD_W-6];
  wire [LANES-1:0] sig_act = sig_desc[AW+QN_TAG_W+:LANES];
  wire [AW-1:0] sig_addr = sig_desc[QN_TAG_W+:AW];
  wire [QN_TAG_W-1:0] sig_tag = sig_desc[QN_TAG_W-1:0];

  integer slot;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_busy <= {LOOP{1'b0}};
      for (slot = 0; slot < LOOP; slot = slot + 1) ring_trip[slot] <= TRIP_FIRST;
    end else begin
      ring_busy <= {loop_enter || loop_busy, ring_busy[LOOP-1:1]};
      for (slot = 0; slot < LOOP - 1; slot = slot + 1) ring_trip[slot] <= ring_trip[slot+1];
      ring_trip[LOOP-1] <= loop_trip + TRIP_ONE;
    end
  end

  integer desc_slot;

  always @(posedge clk) begin
    for (desc_slot = 0; desc_slot < LOOP - 1; desc_slot = desc_slot + 1)
    ring_desc[desc_slot] <= ring_desc[desc_slot+1];
    ring_desc[LOOP-1] <= loop_enter ? enter_desc[SIG_ENTRY] : ring_desc[0];
  end

  // Pooling delay
  localparam integer PD_W = 1 + 1 + 1 + 1 + 1 + LANES + AW + AW + QN_TAG_W;

  reg [POOL_AT:1] pool_valid;
  reg [ PD_W-1:0] pool_desc  [1:POOL_AT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pool_valid <= {POOL_AT{1'b0}};
    else pool_valid <= {pool_valid[POOL_AT-1:1], start && op_pool};
  end

  integer pool_stage;

  always @(posedge clk) begin
    pool_desc[1] <= {
      op_max,
      pool_upper,
      pool_complete,
      vseq_vec_c_fp32,
      vseq_vec_cmd_last,
      pool_act,
      vseq_vec_imm[AW-1:0],
      vseq_vec_c_addr,
      vseq_vec_tag
    };
    for (pool_stage = 2; pool_stage <= POOL_AT; pool_stage = pool_stage + 1)
    pool_desc[pool_stage] <= pool_desc[pool_stage-1];
  end

  wire pool_pass = pool_valid[POOL_AT];
  wire [PD_W-1:0] pool_head = pool_desc[POOL_AT];
  wire pool_max = pool_head[PD_W-1];
  wire pool_head_upper = pool_head[PD_W-2];
  wire pool_head_complete = pool_head[PD_W-3];
  wire pool_fp32 = pool_head[PD_W-4];
  wire pool_last = pool_head[PD_W-5];
  wire [LANES-1:0] pool_head_act = pool_head[2*AW+QN_TAG_W+:LANES];
  wire [AW-1:0] pool_mask_addr = pool_head[AW+QN_TAG_W+:AW];
  wire [AW-1:0] pool_addr = pool_head[QN_TAG_W+:AW];
  wire [QN_TAG_W-1:0] pool_tag = pool_head[QN_TAG_W-1:0];

  // Lanes
  wire [1:0] quad = vseq_vec_sum_base + {1'b0, half};
  wire chan_first = issue && op_acc && vseq_vec_group_first && !half;
  wire chan_last = issue && op_acc && vseq_vec_group_last && half;
  wire in_front = pool_pass || sig_pass;

  reg [FP32_W-1:0] mul1_operand;
  reg [FP32_W-1:0] mul2_operand;
  reg [FP32_W-1:0] pow2_exp;
  wire [LANES*FP32_W-1:0] lane_results;
  wire [QUADS*FP32_W-1:0] lane_sums[0:LANES-1];
  wire [2*LANES-1:0] pool_index;

  // top window row in the first cycle of a pooling group, bottom row in the second
  wire [2*LANES*FP32_W-1:0] pair_row = half ? vseq_vec_b : vseq_vec_a;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [FP32_W-1:0] a_low = vseq_vec_a[lane*FP32_W+:FP32_W];
      wire [FP32_W-1:0] a_high = vseq_vec_a[(lane+LANES)*FP32_W+:FP32_W];
      wire [FP32_W-1:0] b_low = vseq_vec_b[lane*FP32_W+:FP32_W];
      wire [FP32_W-1:0] b_high = vseq_vec_b[(lane+LANES)*FP32_W+:FP32_W];
      wire [FP32_W-1:0] a_half = half ? a_high : a_low;
      wire [FP32_W-1:0] b_half = half ? b_high : b_low;
      wire [FP32_W-1:0] sig_s;
      wire [FP32_W-1:0] sig_factor;
      wire [FP32_W-1:0] pool_x;
      wire [FP32_W-1:0] pool_y;

      qn_vec_sigmoid u_sigmoid (
          .clk       (clk),
          .in_x      (op_sig_bwd ? b_half : a_half),
          .in_factor (a_half),
          .loop_enter(loop_enter),
          .loop_trip (loop_trip),
          .out_s     (sig_s),
          .out_factor(sig_factor)
      );

      qn_vec_pool u_pool (
          .clk      (clk),
          .in_max   (op_max),
          .in_first (pair_row[2*lane*FP32_W+:FP32_W]),
          .in_second(pair_row[(2*lane+1)*FP32_W+:FP32_W]),
          .out_max  (pool_max),
          .out_x    (pool_x),
          .out_y    (pool_y),
          .out_index(pool_index[2*lane+:2])
      );

      wire [FP32_W-1:0] front_x = pool_pass ? pool_x : (sig_bwd ? FP32_ONE : sig_s);
      wire [FP32_W-1:0] front_y = pool_pass ? pool_y :
          (sig_bwd ? {~sig_s[FP32_W-1], sig_s[FP32_W-2:0]} : NEG_ZERO);

      qn_vec_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .in_a(a_half),
          .in_b(b_half),
          .op_sum(op_sum),
          .op_diff(op_diff),
          .op_relu(op_relu),
          .op_relu_bwd(op_relu_bwd),
          .op_acc(issue && op_acc && act_half[lane]),
          .in_quad(quad),
          .in_chan_first(chan_first),
          .in_chan_last(chan_last),
          .in_front(in_front),
          .front_x(front_x),
          .front_y(front_y),
          .front_own(sig_pass && sig_bwd),
          .front_mul1(sig_s),
          .front_mul2(sig_factor),
          .mul1_operand(mul1_operand),
          .mul2_operand(mul2_operand),
          .out_result(lane_results[lane*FP32_W+:FP32_W]),
          .out_sums(lane_sums[lane])
      );
    end
  endgenerate

  // Chain pass
  wire direct_pass = issue && op_direct && !op_acc;
  wire pass_out = direct_pass || pool_pass || sig_pass;

  // pass fields: half, wide, fp32, last, grad, mul1 select, pow2, pool, mask, upper, complete,
  // act, addr, mask addr, tag, window index
  localparam integer CD_W = 1 + 1 + 1 + 1 + 1 + 2 + 1 + 1 + 1 + 1 + 1 + LANES + AW + AW + QN_TAG_W +
      2 * LANES;
  localparam integer CD_HALF = CD_W - 1;
  localparam integer CD_WIDE = CD_W - 2;
  localparam integer CD_FP32 = CD_W - 3;
  localparam integer CD_LAST = CD_W - 4;
  localparam integer CD_GRAD = CD_W - 5;
  localparam integer CD_MUL1 = CD_W - 6;
  localparam integer CD_POW2 = CD_W - 8;
  localparam integer CD_POOL = CD_W - 9;
  localparam integer CD_MASK = CD_W - 10;
  localparam integer CD_UPPER = CD_W - 11;
  localparam integer CD_COMPLETE = CD_W - 12;
  localparam integer CD_TAG = 2 * LANES;
  localparam integer CD_MASK_ADDR = CD_TAG + QN_TAG_W;
  localparam integer CD_ADDR = CD_MASK_ADDR + AW;
  localparam integer CD_ACT = CD_ADDR + AW;

  reg [CD_W-1:0] pass_desc;
  always @(*) begin
    if (pool_pass)
      pass_desc = {
        1'b0,
        1'b0,
        pool_fp32,
        pool_last,
        1'b0,
        pool_max ? MUL1_ONE : MUL1_QUARTER,
        1'b0,
        1'b1,
        pool_max,
        pool_head_upper,
        pool_head_complete,
        pool_head_act,
        pool_addr,
        pool_mask_addr,
        pool_tag,
        pool_index
      };
    else if (sig_pass)
      pass_desc = {
        sig_half,
        sig_wide,
        sig_fp32,
        sig_last,
        sig_grad,
        MUL1_ONE,
        1'b0,
        1'b0,
        1'b0,
        1'b0,
        1'b0,
        sig_act,
        sig_addr,
        {AW{1'b0}},
        sig_tag,
        {2 * LANES{1'b0}}
      };
    else
      pass_desc = {
        half,
        wide,
        vseq_vec_c_fp32,
        vseq_vec_cmd_last,
        op_grad,
        op_imm ? MUL1_IMM : (op_quarter ? MUL1_QUARTER : MUL1_ONE),
        op_diff,
        1'b0,
        1'b0,
        1'b0,
        1'b0,
        act_half,
        vseq_vec_c_addr,
        {AW{1'b0}},
        vseq_vec_tag,
        {2 * LANES{1'b0}}
      };
  end

  // Control pipeline
  reg [ DONE_AT:1] pipe_out;
  reg [  CD_W-1:0] pipe_desc[  1:DONE_AT];
  reg [FP32_W-1:0] pipe_imm [1:MUL1_AT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_out <= {DONE_AT{1'b0}};
    else pipe_out <= {pipe_out[DONE_AT-1:1], pass_out};
  end

  reg [DONE_AT:1] pipe_snap;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_snap <= {DONE_AT{1'b0}};
    else pipe_snap <= {pipe_snap[DONE_AT-1:1], chan_last};
  end

  integer pipe_stage;

  always @(posedge clk) begin
    pipe_desc[1] <= pass_desc;
    pipe_imm[1]  <= vseq_vec_imm;
    for (pipe_stage = 2; pipe_stage <= DONE_AT; pipe_stage = pipe_stage + 1)
    pipe_desc[pipe_stage] <= pipe_desc[pipe_stage-1];
    for (pipe_stage = 2; pipe_stage < MUL1_AT; pipe_stage = pipe_stage + 1)
    pipe_imm[pipe_stage] <= pipe_imm[pipe_stage-1];

    // multiplier operands, one cycle ahead of use
    case (pipe_desc[MUL1_AT-1][CD_MUL1-:2])
      MUL1_IMM: mul1_operand <= pipe_imm[MUL1_AT-1];
      MUL1_QUARTER: mul1_operand <= FP32_QUARTER;
      default: mul1_operand <= FP32_ONE;
    endcase
    mul2_operand <= pipe_desc[MUL2_AT-1][CD_POW2] ? pow2_exp : FP32_ONE;
    pow2_exp <= {1'b0, upd_vec_ls_exp + EXP_BIAS, {QN_FP32_EXP_LSB{1'b0}}};
  end

  // Finished passes
  wire [CD_W-1:0] done_desc = pipe_desc[DONE_AT];
  wire done_valid = pipe_out[DONE_AT];
  wire done_half = done_desc[CD_HALF];
  wire done_wide = done_desc[CD_WIDE];
  wire done_fp32 = done_desc[CD_FP32];
  wire done_last = done_desc[CD_LAST];
  wire done_grad = done_desc[CD_GRAD];
  wire done_pool = done_desc[CD_POOL];
  wire done_mask = done_desc[CD_MASK];
  wire done_upper = done_desc[CD_UPPER];
  wire done_complete = done_desc[CD_COMPLETE];
  wire [LANES-1:0] done_act = done_desc[CD_ACT+:LANES];
  wire [AW-1:0] done_addr = done_desc[CD_ADDR+:AW];
  wire [AW-1:0] done_mask_addr = done_desc[CD_MASK_ADDR+:AW];
  wire [QN_TAG_W-1:0] done_tag = done_desc[CD_TAG+:QN_TAG_W];
  wire [2*LANES-1:0] done_index = done_desc[2*LANES-1:0];

  // Channel reduction
  reg [FP32_W-1:0] wait_bias;
  reg [AW-1:0] wait_addr;
  reg [C_LANE_W-1:0] wait_lane;
  reg wait_fp32;
  reg wait_emit;
  reg wait_last;
  reg [QN_TAG_W-1:0] wait_tag;
  reg [32*FP32_W-1:0] snap_sums;

  // The tree copies the sums one cycle after the channel's last add has come back, which is
  // before the first add of the next channel can come back.
  wire tree_load = pipe_snap[SNAP_AT];
  wire tree_word_valid;
  wire [AW-1:0] tree_word_addr;
  wire [WW-1:0] tree_word_data;
  wire tree_word_fp32;
  wire tree_word_last;
  wire [QN_TAG_W-1:0] tree_word_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tree_wait <= 1'b0;
    else if (start && op_acc && vseq_vec_group_last) tree_wait <= 1'b1;
    else if (tree_load) tree_wait <= 1'b0;
  end

  always @(posedge clk) begin
    if (start && op_acc && vseq_vec_group_last) begin
      wait_bias <= vseq_vec_b[FP32_W-1:0];
      wait_addr <= vseq_vec_c_addr;
      wait_lane <= vseq_vec_c_lane;
      wait_fp32 <= vseq_vec_c_fp32;
      wait_emit <= acc_emit;
      wait_last <= vseq_vec_cmd_last;
      wait_tag  <= vseq_vec_tag;
    end
  end

  // partial sum p sits in lane p mod 8, quad p div 8
  integer sum_quad;
  integer sum_lane;
  always @(*) begin
    for (sum_quad = 0; sum_quad < QUADS; sum_quad = sum_quad + 1)
    for (sum_lane = 0; sum_lane < LANES; sum_lane = sum_lane + 1)
    snap_sums[(sum_quad*LANES+sum_lane)*FP32_W+:FP32_W] =
            lane_sums[sum_lane][sum_quad*FP32_W+:FP32_W];
  end

  qn_vec_tree u_tree (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (tree_load),
      .load_sums (snap_sums),
      .load_bias (wait_bias),
      .load_addr (wait_addr),
      .load_lane (wait_lane),
      .load_fp32 (wait_fp32),
      .load_emit (wait_emit),
      .load_last (wait_last),
      .load_tag  (wait_tag),
      .busy      (tree_busy),
      .word_valid(tree_word_valid),
      .word_addr (tree_word_addr),
      .word_data (tree_word_data),
      .word_fp32 (tree_word_fp32),
      .word_last (tree_word_last),
      .word_tag  (tree_word_tag)
  );

  // Output queue
  qn_vec_out #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .done_valid     (done_valid),
      .done_half      (done_half),
      .done_wide      (done_wide),
      .done_fp32      (done_fp32),
      .done_last      (done_last),
      .done_grad      (done_grad),
      .done_pool      (done_pool),
      .done_mask      (done_mask),
      .done_upper     (done_upper),
      .done_complete  (done_complete),
      .done_act       (done_act),
      .done_addr      (done_addr),
      .done_mask_addr (done_mask_addr),
      .done_tag       (done_tag),
      .done_index     (done_index),
      .lane_results   (lane_results),
      .tree_word_valid(tree_word_valid),
      .tree_word_addr (tree_word_addr),
      .tree_word_data (tree_word_data),
      .tree_word_fp32 (tree_word_fp32),
      .tree_word_last (tree_word_last),
      .tree_word_tag  (tree_word_tag),
      .out_pop        (out_pop),
      .vec_wb_valid   (vec_wb_valid),
      .wb_vec_ready   (wb_vec_ready),
      .vec_wb_addr    (vec_wb_addr),
      .vec_wb_data    (vec_wb_data),
      .vec_wb_fmt     (vec_wb_fmt),
      .vec_wb_grad    (vec_wb_grad),
      .vec_wb_last    (vec_wb_last),
      .vec_wb_tag     (vec_wb_tag)
  );

endmodule
