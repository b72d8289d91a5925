// The vector unit runs a group of 16 elements through eight FP32 lanes in two cycles, low half
// first, and keeps no copy of the group because the sequencer holds it until the second cycle.
// A group only starts when the output FIFO has room reserved for every word it will write, so
// the arithmetic pipeline never stalls. BIAS_GRAD groups accumulate in the lanes and each
// finished channel is reduced by qn_vec_tree while the next one accumulates.
module qn_vec (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         vseq_vec_valid,
    output wire         vec_vseq_ready,
    input  wire [  7:0] vseq_vec_op,
    input  wire [  2:0] vseq_vec_tag,
    input  wire [ 31:0] vseq_vec_imm,
    input  wire [511:0] vseq_vec_a,
    input  wire [511:0] vseq_vec_b,
    input  wire [ 15:0] vseq_vec_act,
    input  wire [ 12:0] vseq_vec_c_addr,
    input  wire         vseq_vec_c_fp32,
    input  wire [  3:0] vseq_vec_c_lane,
    input  wire [  1:0] vseq_vec_sum_base,
    input  wire         vseq_vec_group_first,
    input  wire         vseq_vec_group_last,
    input  wire         vseq_vec_cmd_last,
    input  wire [  7:0] upd_vec_ls_exp,
    output reg          vec_wb_valid,
    input  wire         wb_vec_ready,
    output reg  [ 12:0] vec_wb_addr,
    output reg  [255:0] vec_wb_data,
    output reg  [  1:0] vec_wb_fmt,
    output reg          vec_wb_grad,
    output reg          vec_wb_last,
    output reg  [  2:0] vec_wb_tag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  `include "qn_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = QN_SPAD_AW;
  localparam integer WW = QN_WORD_W;
  localparam integer LANES = 8;
  localparam integer FP32_W = 32;
  localparam integer BF16_W = 16;
  localparam integer QUADS = 4;
  localparam integer OUT_DEPTH = 16;
  localparam integer RES_W = $clog2(OUT_DEPTH + 1);
  localparam [31:0] OUT_DEPTH_U = OUT_DEPTH;
  localparam [RES_W-1:0] RES_LIMIT = OUT_DEPTH_U[RES_W-1:0] - 5'd2;

  // cycle after issue at which a lane sees each step
  localparam integer MUL1_AT = 1 + QN_FADD_LAT;
  localparam integer MUL2_AT = MUL1_AT + QN_FMUL_LAT;
  localparam integer DONE_AT = MUL2_AT + QN_FMUL_LAT;
  localparam integer SNAP_AT = MUL1_AT + 1;

  localparam [31:0] FP32_ONE = 32'h3F80_0000;
  localparam [7:0] EXP_BIAS = 8'd127;

  // Operation classes
  wire op_acc = (vseq_vec_op == QN_OP_BIAS_GRAD);
  wire op_sum = (vseq_vec_op == QN_OP_BIAS_ADD) || (vseq_vec_op == QN_OP_ADD);
  wire op_diff = (vseq_vec_op == QN_OP_MSE_GRAD);
  wire op_relu = (vseq_vec_op == QN_OP_RELU);
  wire op_relu_bwd = (vseq_vec_op == QN_OP_RELU_BWD);
  wire op_scale = (vseq_vec_op == QN_OP_SCALE) || (vseq_vec_op == QN_OP_MSE_GRAD);
  wire op_grad = (vseq_vec_op == QN_OP_BIAS_GRAD) || (vseq_vec_op == QN_OP_RELU_BWD) ||
      (vseq_vec_op == QN_OP_MSE_GRAD) || (vseq_vec_op == QN_OP_SIGMOID_BWD) ||
      (vseq_vec_op == QN_OP_MAXPOOL_BWD) || (vseq_vec_op == QN_OP_AVGPOOL_BWD);

  // Issue
  reg half;
  reg [RES_W-1:0] out_reserved;
  reg tree_wait;
  wire tree_busy;
  wire out_pop;

  wire tree_block = tree_wait || tree_busy;
  wire lane_full = vseq_vec_c_fp32 ? (vseq_vec_c_lane[2:0] == 3'd7) : (vseq_vec_c_lane == 4'd15);
  wire acc_emit = vseq_vec_group_last && (lane_full || vseq_vec_cmd_last);
  wire wide = vseq_vec_act[LANES];
  wire [1:0] grp_words = op_acc ? {1'b0, acc_emit} : ((vseq_vec_c_fp32 && wide) ? 2'd2 : 2'd1);
  wire start = vseq_vec_valid && !half && (out_reserved <= RES_LIMIT) &&
      !(tree_block && (!op_acc || vseq_vec_group_last));
  wire issue = start || half;

  assign vec_vseq_ready = half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half <= 1'b0;
      out_reserved <= {RES_W{1'b0}};
    end else begin
      half <= start;
      out_reserved <= out_reserved + (start ? {{(RES_W - 2) {1'b0}}, grp_words} : {RES_W{1'b0}}) -
          {{(RES_W - 1) {1'b0}}, out_pop};
    end
  end

  // Lanes
  wire [1:0] quad = vseq_vec_sum_base + {1'b0, half};
  wire [LANES-1:0] act_half = half ? vseq_vec_act[2*LANES-1:LANES] : vseq_vec_act[LANES-1:0];
  wire chan_first = issue && op_acc && vseq_vec_group_first && !half;
  wire chan_last = issue && op_acc && vseq_vec_group_last && half;

  reg [FP32_W-1:0] mul1_operand;
  reg [FP32_W-1:0] mul2_operand;
  reg [FP32_W-1:0] pow2_exp;
  wire [FP32_W-1:0] lane_result[0:LANES-1];
  wire [QUADS*FP32_W-1:0] lane_sums[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      qn_vec_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .in_a(half ? vseq_vec_a[(lane+LANES)*FP32_W+:FP32_W] : vseq_vec_a[lane*FP32_W+:FP32_W]),
          .in_b(half ? vseq_vec_b[(lane+LANES)*FP32_W+:FP32_W] : vseq_vec_b[lane*FP32_W+:FP32_W]),
          .op_sum(op_sum),
          .op_diff(op_diff),
          .op_relu(op_relu),
          .op_relu_bwd(op_relu_bwd),
          .op_acc(issue && op_acc && act_half[lane]),
          .in_quad(quad),
          .in_chan_first(chan_first),
          .in_chan_last(chan_last),
          .mul1_operand(mul1_operand),
          .mul2_operand(mul2_operand),
          .out_result(lane_result[lane]),
          .out_sums(lane_sums[lane])
      );
    end
  endgenerate

  // Control pipeline
  reg [DONE_AT:1] pipe_out;
  reg [DONE_AT:1] pipe_snap;
  reg [DONE_AT:1] pipe_half;
  reg [DONE_AT:1] pipe_wide;
  reg [DONE_AT:1] pipe_fp32;
  reg [DONE_AT:1] pipe_last;
  reg [DONE_AT:1] pipe_grad;
  reg [DONE_AT:1] pipe_scale;
  reg [DONE_AT:1] pipe_mse;
  reg [LANES-1:0] pipe_act[1:DONE_AT];
  reg [AW-1:0] pipe_addr[1:DONE_AT];
  reg [2:0] pipe_tag[1:DONE_AT];
  reg [FP32_W-1:0] pipe_imm[1:MUL1_AT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_out  <= {DONE_AT{1'b0}};
      pipe_snap <= {DONE_AT{1'b0}};
    end else begin
      pipe_out  <= {pipe_out[DONE_AT-1:1], issue && !op_acc};
      pipe_snap <= {pipe_snap[DONE_AT-1:1], chan_last};
    end
  end

  integer stage;
  always @(posedge clk) begin
    pipe_half <= {pipe_half[DONE_AT-1:1], half};
    pipe_wide <= {pipe_wide[DONE_AT-1:1], wide};
    pipe_fp32 <= {pipe_fp32[DONE_AT-1:1], vseq_vec_c_fp32};
    pipe_last <= {pipe_last[DONE_AT-1:1], vseq_vec_cmd_last};
    pipe_grad <= {pipe_grad[DONE_AT-1:1], op_grad};
    pipe_scale <= {pipe_scale[DONE_AT-1:1], op_scale};
    pipe_mse <= {pipe_mse[DONE_AT-1:1], op_diff};
    pipe_act[1] <= act_half;
    pipe_addr[1] <= vseq_vec_c_addr;
    pipe_tag[1] <= vseq_vec_tag;
    pipe_imm[1] <= vseq_vec_imm;
    for (stage = 2; stage <= DONE_AT; stage = stage + 1) begin
      pipe_act[stage]  <= pipe_act[stage-1];
      pipe_addr[stage] <= pipe_addr[stage-1];
      pipe_tag[stage]  <= pipe_tag[stage-1];
    end
    for (stage = 2; stage < MUL1_AT; stage = stage + 1) pipe_imm[stage] <= pipe_imm[stage-1];

    // multiplier operands, one cycle ahead of use
    mul1_operand <= pipe_scale[MUL1_AT-1] ? pipe_imm[MUL1_AT-1] : FP32_ONE;
    mul2_operand <= pipe_mse[MUL2_AT-1] ? pow2_exp : FP32_ONE;
    pow2_exp <= {1'b0, upd_vec_ls_exp + EXP_BIAS, 23'd0};
  end

  // Element-wise output words
  reg [LANES*BF16_W-1:0] bf16_low;
  reg [LANES*FP32_W-1:0] fp32_word;
  wire [LANES*BF16_W-1:0] bf16_half;

  integer lane_index;
  always @(*) begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1)
    fp32_word[lane_index*FP32_W+:FP32_W] =
          pipe_act[DONE_AT][lane_index] ? lane_result[lane_index] : {FP32_W{1'b0}};
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_round
      qn_f32_to_bf16 u_round (
          .in_value (fp32_word[lane*FP32_W+:FP32_W]),
          .out_value(bf16_half[lane*BF16_W+:BF16_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (pipe_out[DONE_AT] && !pipe_half[DONE_AT]) bf16_low <= bf16_half;
  end

  wire done_fp32 = pipe_fp32[DONE_AT];
  wire done_half = pipe_half[DONE_AT];
  wire ew_push = pipe_out[DONE_AT] && (done_fp32 ? (!done_half || pipe_wide[DONE_AT]) : done_half);
  wire ew_last = pipe_last[DONE_AT] && (done_fp32 ? (done_half || !pipe_wide[DONE_AT]) : done_half);
  wire [AW-1:0] ew_addr = pipe_addr[DONE_AT] + {{(AW - 1) {1'b0}}, done_fp32 && done_half};
  wire [WW-1:0] ew_data = done_fp32 ? fp32_word : {bf16_half, bf16_low};

  // Channel reduction
  reg [FP32_W-1:0] wait_bias;
  reg [AW-1:0] wait_addr;
  reg [3:0] wait_lane;
  reg wait_fp32;
  reg wait_emit;
  reg wait_last;
  reg [2:0] wait_tag;
  reg [32*FP32_W-1:0] snap_sums;

  // The tree copies the sums one cycle after the channel's last add has come back, which is
  // before the first add of the next channel can come back.
  wire tree_load = pipe_snap[SNAP_AT];
  wire tree_word_valid;
  wire [AW-1:0] tree_word_addr;
  wire [WW-1:0] tree_word_data;
  wire tree_word_fp32;
  wire tree_word_last;
  wire [2:0] tree_word_tag;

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

  // Output FIFO
  localparam integer OUT_W = AW + WW + 2 + 1 + 1 + QN_TAG_W;

  wire out_push = ew_push || tree_word_valid;
  wire [OUT_W-1:0] out_push_data = tree_word_valid ?
      {tree_word_addr, tree_word_data, tree_word_fp32 ? QN_FMT_FP32 : QN_FMT_BF16, 1'b1,
       tree_word_last, tree_word_tag} :
      {ew_addr, ew_data, done_fp32 ? QN_FMT_FP32 : QN_FMT_BF16, pipe_grad[DONE_AT], ew_last,
       pipe_tag[DONE_AT]};
  // Only the bound checker looks at this, because the reservations keep the FIFO from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_head_valid;
  wire [OUT_W-1:0] out_head;

  /* verilator lint_off PINCONNECTEMPTY */
  // The reservation counter replaces the fill count.
  qn_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data (out_push_data),
      .pop_valid (out_head_valid),
      .pop_ready (out_pop),
      .pop_data  (out_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out_pop = out_head_valid && (!vec_wb_valid || wb_vec_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vec_wb_valid <= 1'b0;
    else if (out_pop) vec_wb_valid <= 1'b1;
    else if (wb_vec_ready) vec_wb_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (out_pop) begin
      {vec_wb_addr, vec_wb_data, vec_wb_fmt, vec_wb_grad, vec_wb_last, vec_wb_tag} <= out_head;
    end
  end

endmodule
