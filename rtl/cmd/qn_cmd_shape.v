// Operand shapes and static field checks of one command
module qn_cmd_shape (
    cmd,
    is_dma,
    is_load,
    is_cvt,
    is_conv,
    is_fc,
    is_vec,
    is_pool,
    is_commit,
    out_rows_m1,
    out_cols_m1_div8,
    kernel_bad,
    map_big,
    slot_valid,
    slot_base,
    slot_a,
    slot_b,
    slot_c,
    slot_d,
    slot_double,
    slot_drop_last,
    slot_row_term,
    field_bad,
    align_bad,
    master_target
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_cmd.vh"

  localparam integer AW = QN_SPAD_AW;
  localparam integer A_W = QN_FACTOR_A_W;
  localparam integer B_W = QN_FACTOR_B_W;
  localparam integer C_W = QN_FACTOR_C_W;
  localparam integer D_W = QN_FACTOR_D_W;
  localparam integer FP32_SHIFT = QN_FP32_LANES_LOG2;
  localparam integer BF16_SHIFT = QN_BF16_LANES_LOG2;
  localparam integer IN_A = QN_HULL_IN_A;
  localparam integer IN_B = QN_HULL_IN_B;
  localparam integer OUT_C = QN_HULL_OUT_C;
  localparam integer OUT_D = QN_HULL_OUT_D;

  // Operand words are a*b*c*d, doubled when double, one less when drop_last, plus the DMA row
  // term when row_term.
  localparam integer SLOT_BASE = 0;
  localparam integer SLOT_A = SLOT_BASE + AW;
  localparam integer SLOT_B = SLOT_A + A_W;
  localparam integer SLOT_C = SLOT_B + B_W;
  localparam integer SLOT_D = SLOT_C + C_W;
  localparam integer SLOT_DOUBLE = SLOT_D + D_W;
  localparam integer SLOT_DROP_LAST = SLOT_DOUBLE + 1;
  localparam integer SLOT_ROW_TERM = SLOT_DROP_LAST + 1;
  localparam integer SLOT_VALID = SLOT_ROW_TERM + 1;
  localparam integer SLOT_W = SLOT_VALID + 1;

  // counts, one bit wider than their minus-one fields
  localparam integer CHANNELS_W = QN_F_CONV_CIN_W + 1;
  localparam integer ROWS_W = QN_F_CONV_H_W + 1;
  localparam integer KERNEL_W = QN_F_CONV_K_W + 1;
  localparam integer TILES_W = QN_F_CONV_COUT_W - BF16_SHIFT + 1;
  localparam integer COL_GROUPS_W = QN_F_CONV_W_W - BF16_SHIFT;
  localparam integer IN_ROW_WORDS_W = COL_GROUPS_W + 1;
  localparam integer OUT_COLS8_W = QN_F_CONV_W_W + 1 - FP32_SHIFT;
  localparam integer IMAGES_W = QN_F_FC_IMG_W + 1;
  localparam integer FC_IN_GROUPS_W = QN_F_FC_IN_W - FP32_SHIFT;
  localparam integer VEC_COL_GROUPS_W = QN_F_VEC_W_W - FP32_SHIFT;

  localparam [QN_F_FC_OUT_W-1:0] BWD_OUT_LAST = 15;
  localparam [QN_F_DMA_FMT_W-1:0] FMT_RESERVED = 2'd3;
  localparam [B_W-1:0] ONE_B = 1;
  localparam [C_W-1:0] ONE_C = 1;
  localparam [D_W-1:0] ONE_D = 1;

  localparam [31:0] MASTER_FIRST_U = QN_MASTER_FIRST;
  localparam [AW-1:0] MASTER_FIRST = MASTER_FIRST_U[AW-1:0];

  input wire [QN_CMD_W-1:0] cmd;
  input wire is_dma;
  input wire is_load;
  input wire is_cvt;
  input wire is_conv;
  input wire is_fc;
  input wire is_vec;
  input wire is_pool;
  input wire is_commit;
  input wire [ROWS_W-1:0] out_rows_m1;
  input wire [OUT_COLS8_W-1:0] out_cols_m1_div8;
  input wire kernel_bad;
  input wire map_big;
  output wire [QN_HULLS-1:0] slot_valid;
  output wire [QN_HULLS_W-1:0] slot_base;
  output wire [QN_HULLS*A_W-1:0] slot_a;
  output wire [QN_HULLS*B_W-1:0] slot_b;
  output wire [QN_HULLS*C_W-1:0] slot_c;
  output wire [QN_HULLS*D_W-1:0] slot_d;
  output wire [QN_HULLS-1:0] slot_double;
  output wire [QN_HULLS-1:0] slot_drop_last;
  output wire [QN_HULLS-1:0] slot_row_term;
  output reg field_bad;
  output wire align_bad;
  output wire master_target;

  function [SLOT_W-1:0] pack;
    input [AW-1:0] base;
    input [A_W-1:0] a;
    input [B_W-1:0] b;
    input [C_W-1:0] c;
    input [D_W-1:0] d;
    input doubled;
    input drop_last;
    input row_term;
    begin
      pack = {1'b1, row_term, drop_last, doubled, d, c, b, a, base};
    end
  endfunction

  reg     [        SLOT_W-1:0] slot[0:QN_HULLS-1];
  wire    [     QN_F_OP_W-1:0] op;
  wire    [QN_F_ARR_PAD_W-1:0] pad;

  integer                      k;

  assign op  = cmd[QN_F_OP_LSB+:QN_F_OP_W];
  assign pad = cmd[QN_F_ARR_PAD_LSB+:QN_F_ARR_PAD_W];

  genvar g;
  generate
    for (g = 0; g < QN_HULLS; g = g + 1) begin : g_slot
      assign slot_valid[g] = slot[g][SLOT_VALID];
      assign slot_base[g*AW+:AW] = slot[g][SLOT_BASE+:AW];
      assign slot_a[g*A_W+:A_W] = slot[g][SLOT_A+:A_W];
      assign slot_b[g*B_W+:B_W] = slot[g][SLOT_B+:B_W];
      assign slot_c[g*C_W+:C_W] = slot[g][SLOT_C+:C_W];
      assign slot_d[g*D_W+:D_W] = slot[g][SLOT_D+:D_W];
      assign slot_double[g] = slot[g][SLOT_DOUBLE];
      assign slot_drop_last[g] = slot[g][SLOT_DROP_LAST];
      assign slot_row_term[g] = slot[g][SLOT_ROW_TERM];
    end
  endgenerate

  // addresses and DMA fields
  wire [AW-1:0] addr_a = cmd[QN_F_ARR_A_LSB+:AW];
  wire [AW-1:0] addr_b = cmd[QN_F_ARR_B_LSB+:AW];
  wire [AW-1:0] addr_c = cmd[QN_F_ARR_C_LSB+:AW];
  wire [AW-1:0] dma_spad = cmd[QN_F_DMA_SPAD_LSB+:AW];
  wire [QN_F_DMA_FMT_W-1:0] dma_fmt = cmd[QN_F_DMA_FMT_LSB+:QN_F_DMA_FMT_W];
  wire [QN_F_DMA_SSTR2_W-1:0] spad_plane_stride = cmd[QN_F_DMA_SSTR2_LSB+:QN_F_DMA_SSTR2_W];
  wire [QN_F_DMA_LEN2_W-1:0] dma_planes_m1 = cmd[QN_F_DMA_LEN2_LSB+:QN_F_DMA_LEN2_W];
  wire [QN_F_COMMIT_CNT_W-1:0] commit_entries_m1 = cmd[QN_F_COMMIT_CNT_LSB+:QN_F_COMMIT_CNT_W];

  // convolution sizes
  wire [QN_F_CONV_CIN_W-1:0] conv_in_channels_m1 = cmd[QN_F_CONV_CIN_LSB+:QN_F_CONV_CIN_W];
  wire [QN_F_CONV_COUT_W-1:0] conv_out_channels_m1 = cmd[QN_F_CONV_COUT_LSB+:QN_F_CONV_COUT_W];
  wire [QN_F_CONV_H_W-1:0] conv_rows_m1 = cmd[QN_F_CONV_H_LSB+:QN_F_CONV_H_W];
  wire [COL_GROUPS_W-1:0] conv_col_groups_m1 = cmd[QN_F_CONV_W_LSB+BF16_SHIFT+:COL_GROUPS_W];
  wire [QN_F_CONV_K_W-1:0] conv_kernel_m1 = cmd[QN_F_CONV_K_LSB+:QN_F_CONV_K_W];
  wire [CHANNELS_W-1:0] conv_in_channels = {1'b0, conv_in_channels_m1} + 1'b1;
  wire [CHANNELS_W-1:0] conv_out_channels = {1'b0, conv_out_channels_m1} + 1'b1;
  wire [TILES_W-1:0] conv_channel_tiles =
      {1'b0, conv_out_channels_m1[QN_F_CONV_COUT_W-1:BF16_SHIFT]} + 1'b1;
  wire [ROWS_W-1:0] conv_rows = {1'b0, conv_rows_m1} + 1'b1;
  wire [KERNEL_W-1:0] conv_kernel = {1'b0, conv_kernel_m1} + 1'b1;
  wire [IN_ROW_WORDS_W-1:0] conv_in_row_words = {1'b0, conv_col_groups_m1} + 1'b1;
  wire [ROWS_W-1:0] conv_out_rows = out_rows_m1 + 1'b1;
  wire [OUT_COLS8_W-1:0] conv_out_row_words_bf16 = {1'b0, out_cols_m1_div8[OUT_COLS8_W-1:1]} + 1'b1;
  wire [C_W-1:0] conv_out_row_words_fp32 = {1'b0, out_cols_m1_div8} + 1'b1;
  wire arr_fp32 = cmd[QN_F_ARR_FP32];
  wire arr_acc = cmd[QN_F_ARR_ACC];
  wire [C_W-1:0] conv_out_row_words = arr_fp32 ? conv_out_row_words_fp32 :
      {1'b0, conv_out_row_words_bf16};

  // convolution factors
  wire [A_W-1:0] in_channels_a = {{(A_W - CHANNELS_W) {1'b0}}, conv_in_channels};
  wire [A_W-1:0] out_channels_a = {{(A_W - CHANNELS_W) {1'b0}}, conv_out_channels};
  wire [A_W-1:0] channel_tiles_a = {{(A_W - TILES_W) {1'b0}}, conv_channel_tiles};
  wire [B_W-1:0] in_channels_b = {{(B_W - CHANNELS_W) {1'b0}}, conv_in_channels};
  wire [B_W-1:0] rows_b = {{(B_W - ROWS_W) {1'b0}}, conv_rows};
  wire [B_W-1:0] out_rows_b = {{(B_W - ROWS_W) {1'b0}}, conv_out_rows};
  wire [C_W-1:0] in_row_words_c = {{(C_W - IN_ROW_WORDS_W) {1'b0}}, conv_in_row_words};
  wire [C_W-1:0] out_row_words_bf16_c = {{(C_W - OUT_COLS8_W) {1'b0}}, conv_out_row_words_bf16};

  // fully connected sizes
  wire [A_W-1:0] fc_images = {{(A_W - IMAGES_W + 1) {1'b0}}, cmd[QN_F_FC_IMG_LSB+:QN_F_FC_IMG_W]} +
      1'b1;
  wire [FC_IN_GROUPS_W-1:0] fc_in_m1_div8 = cmd[QN_F_FC_IN_LSB+FP32_SHIFT+:FC_IN_GROUPS_W];
  wire [QN_F_FC_OUT_W-1:0] fc_out_m1 = cmd[QN_F_FC_OUT_LSB+:QN_F_FC_OUT_W];
  wire [A_W-1:0] fc_outputs = {1'b0, fc_out_m1} + 1'b1;
  wire [B_W-1:0] fc_in_words_bf16 = {{(B_W - FC_IN_GROUPS_W + 1) {1'b0}},
                                     fc_in_m1_div8[FC_IN_GROUPS_W-1:1]} + 1'b1;
  wire [B_W-1:0] fc_in_words_fp32 = {{(B_W - FC_IN_GROUPS_W) {1'b0}}, fc_in_m1_div8} + 1'b1;
  wire [B_W-1:0] fc_out_words_bf16 = {{(B_W - QN_F_FC_OUT_W + BF16_SHIFT) {1'b0}},
                                      fc_out_m1[QN_F_FC_OUT_W-1:BF16_SHIFT]} + 1'b1;
  wire [B_W-1:0] fc_out_words_fp32 = {{(B_W - QN_F_FC_OUT_W + FP32_SHIFT) {1'b0}},
                                      fc_out_m1[QN_F_FC_OUT_W-1:FP32_SHIFT]} + 1'b1;

  wire [B_W-1:0] fc_out_words_c = arr_fp32 ? fc_out_words_fp32 : fc_out_words_bf16;
  wire [B_W-1:0] fc_in_words_c = arr_fp32 ? fc_in_words_fp32 : fc_in_words_bf16;

  // vector sizes
  wire [QN_F_VEC_CH_W-1:0] vec_channels_m1 = cmd[QN_F_VEC_CH_LSB+:QN_F_VEC_CH_W];
  wire [A_W-1:0] vec_channels = {{(A_W - QN_F_VEC_CH_W) {1'b0}}, vec_channels_m1} + 1'b1;
  wire [QN_F_VEC_H_W-1:0] vec_rows_m1 = cmd[QN_F_VEC_H_LSB+:QN_F_VEC_H_W];
  wire vec_cols_m1_odd = cmd[QN_F_VEC_W_LSB];
  wire [VEC_COL_GROUPS_W-1:0] vec_cols_m1_div8 = cmd[QN_F_VEC_W_LSB+FP32_SHIFT+:VEC_COL_GROUPS_W];
  wire [B_W-1:0] vec_rows = {{(B_W - QN_F_VEC_H_W) {1'b0}}, vec_rows_m1} + 1'b1;
  // pooled sizes round up, so an odd (malformed) map still has a range to check
  wire [B_W-1:0] vec_pool_rows = {{(B_W - QN_F_VEC_H_W + 1) {1'b0}},
                                  vec_rows_m1[QN_F_VEC_H_W-1:1]} + 1'b1;
  wire fp32_a = cmd[QN_F_VEC_A_FP32];
  wire fp32_b = cmd[QN_F_VEC_B_FP32];
  wire fp32_c = cmd[QN_F_VEC_C_FP32];
  // A pooled row has half the columns, so in FP32 it takes the words of a full BF16 row.
  wire [C_W-1:0] row_words_bf16 = {{(C_W - VEC_COL_GROUPS_W + 1) {1'b0}},
                                   vec_cols_m1_div8[VEC_COL_GROUPS_W-1:1]} + 1'b1;
  wire [C_W-1:0] row_words_fp32 = {{(C_W - VEC_COL_GROUPS_W) {1'b0}}, vec_cols_m1_div8} + 1'b1;
  wire [C_W-1:0] pool_row_words_bf16 = {{(C_W - VEC_COL_GROUPS_W + 2) {1'b0}},
                                        vec_cols_m1_div8[VEC_COL_GROUPS_W-1:2]} + 1'b1;
  wire [A_W-1:0] bias_words_bf16 = {{(A_W - QN_F_VEC_CH_W + BF16_SHIFT) {1'b0}},
                                    vec_channels_m1[QN_F_VEC_CH_W-1:BF16_SHIFT]} + 1'b1;
  wire [A_W-1:0] bias_words_fp32 = {{(A_W - QN_F_VEC_CH_W + FP32_SHIFT) {1'b0}},
                                    vec_channels_m1[QN_F_VEC_CH_W-1:FP32_SHIFT]} + 1'b1;
  wire [C_W-1:0] row_words_a = fp32_a ? row_words_fp32 : row_words_bf16;
  wire [C_W-1:0] row_words_b = fp32_b ? row_words_fp32 : row_words_bf16;
  wire [C_W-1:0] row_words_c = fp32_c ? row_words_fp32 : row_words_bf16;
  wire [C_W-1:0] pool_row_words_a = fp32_a ? row_words_bf16 : pool_row_words_bf16;
  wire [C_W-1:0] pool_row_words_c = fp32_c ? row_words_bf16 : pool_row_words_bf16;
  wire [A_W-1:0] bias_words_b = fp32_b ? bias_words_fp32 : bias_words_bf16;
  wire [A_W-1:0] bias_words_c = fp32_c ? bias_words_fp32 : bias_words_bf16;

  // DMA and COMMIT factors
  wire [A_W-1:0] spad_plane_stride_a = {{(A_W - QN_F_DMA_SSTR2_W) {1'b0}}, spad_plane_stride};
  wire [B_W-1:0] dma_planes_m1_b = {{(B_W - QN_F_DMA_LEN2_W) {1'b0}}, dma_planes_m1};
  wire [A_W-1:0] commit_entries = {{(A_W - QN_F_COMMIT_CNT_W) {1'b0}}, commit_entries_m1} + 1'b1;
  wire [SLOT_W-1:0] dma_slot = pack(
      dma_spad, spad_plane_stride_a, dma_planes_m1_b, ONE_C, ONE_D, 1'b0, 1'b0, 1'b1
  );

  assign master_target = dma_spad >= MASTER_FIRST;
  assign align_bad = is_cvt && (cmd[QN_F_DMA_MEM_LSB] ||
      cmd[QN_F_DMA_MSTR1_LSB] || cmd[QN_F_DMA_MSTR2_LSB]);

  always @* begin
    for (k = 0; k < QN_HULLS; k = k + 1) slot[k] = {SLOT_W{1'b0}};
    field_bad = 1'b0;

    if (is_dma) begin
      if (is_load) slot[OUT_C] = dma_slot;
      else slot[IN_A] = dma_slot;
      if (is_load) begin
        if (dma_fmt == FMT_RESERVED) field_bad = 1'b1;
        if (is_cvt && (dma_fmt != QN_FMT_BF16)) field_bad = 1'b1;
        if (master_target && ((dma_fmt != QN_FMT_FP32) || is_cvt)) field_bad = 1'b1;
      end
    end

    if (is_conv) begin
      case (op)
        QN_OP_CONV_FWD: begin
          slot[IN_A] = pack(addr_a, in_channels_a, rows_b, in_row_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] =
              pack(addr_c, out_channels_a, out_rows_b, conv_out_row_words, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_CONV_BWD: begin
          slot[IN_A] =
              pack(addr_a, out_channels_a, rows_b, in_row_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] =
              pack(addr_c, in_channels_a, out_rows_b, conv_out_row_words, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        default: begin
          slot[IN_A] = pack(addr_a, in_channels_a, rows_b, in_row_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[IN_B] = pack(addr_b, out_channels_a, out_rows_b, out_row_words_bf16_c, ONE_D, 1'b0,
                            1'b0, 1'b0);
          // FP32 gradient words come in pairs. The odd word of the last pair is written as +0
          // when the last tile holds at most 8 output channels, so it stays in the range.
          slot[OUT_C] = pack(addr_c, channel_tiles_a, in_channels_b, conv_kernel, conv_kernel, 1'b1,
                             1'b0, 1'b0);
        end
      endcase
      if (op != QN_OP_CONV_WGRAD)
        slot[IN_B] = pack(
          addr_b, channel_tiles_a, in_channels_b, conv_kernel, conv_kernel, 1'b0, 1'b0, 1'b0
        );
      // an output map with no rows or columns has no range to check
      if (kernel_bad) begin
        if (op == QN_OP_CONV_WGRAD) slot[IN_B] = {SLOT_W{1'b0}};
        else slot[OUT_C] = {SLOT_W{1'b0}};
      end
      if ({1'b0, pad} > conv_kernel_m1) field_bad = 1'b1;
      if (map_big) field_bad = 1'b1;
    end

    if (is_fc) begin
      case (op)
        QN_OP_FC_FWD: begin
          slot[IN_A]  = pack(addr_a, fc_outputs, fc_in_words_bf16, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[IN_B]  = pack(addr_b, fc_images, fc_in_words_bf16, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] = pack(addr_c, fc_images, fc_out_words_c, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_FC_BWD: begin
          slot[IN_A]  = pack(addr_a, fc_outputs, fc_in_words_bf16, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[IN_B]  = pack(addr_b, fc_images, fc_out_words_bf16, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] = pack(addr_c, fc_images, fc_in_words_c, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          if (fc_out_m1 > BWD_OUT_LAST) field_bad = 1'b1;
        end
        default: begin
          slot[IN_A]  = pack(addr_a, fc_images, fc_out_words_bf16, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[IN_B]  = pack(addr_b, fc_images, fc_in_words_bf16, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] = pack(addr_c, fc_outputs, fc_in_words_fp32, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
        end
      endcase
      if ((op != QN_OP_OUTER) && arr_acc && !arr_fp32) field_bad = 1'b1;
    end

    if (is_vec) begin
      case (op)
        QN_OP_BIAS_ADD: begin
          slot[IN_A]  = pack(addr_a, vec_channels, vec_rows, row_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[IN_B]  = pack(addr_b, bias_words_b, ONE_B, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] = pack(addr_c, vec_channels, vec_rows, row_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_BIAS_GRAD: begin
          slot[IN_A]  = pack(addr_a, vec_channels, vec_rows, row_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[IN_B]  = pack(addr_b, bias_words_b, ONE_B, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] = pack(addr_c, bias_words_c, ONE_B, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_RELU_BWD, QN_OP_SIGMOID_BWD, QN_OP_MSE_GRAD, QN_OP_ADD: begin
          slot[IN_A]  = pack(addr_a, vec_channels, vec_rows, row_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[IN_B]  = pack(addr_b, vec_channels, vec_rows, row_words_b, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] = pack(addr_c, vec_channels, vec_rows, row_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_MAXPOOL: begin
          slot[IN_A] = pack(addr_a, vec_channels, vec_rows, row_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] =
              pack(addr_c, vec_channels, vec_pool_rows, pool_row_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_D] = pack(addr_b, vec_channels, vec_pool_rows, pool_row_words_bf16, ONE_D, 1'b0,
                             1'b0, 1'b0);
        end
        QN_OP_MAXPOOL_BWD: begin
          slot[IN_A] =
              pack(addr_a, vec_channels, vec_pool_rows, pool_row_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[IN_B] = pack(addr_b, vec_channels, vec_pool_rows, pool_row_words_bf16, ONE_D, 1'b0,
                            1'b0, 1'b0);
          slot[OUT_C] = pack(addr_c, vec_channels, vec_rows, row_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_AVGPOOL: begin
          slot[IN_A] = pack(addr_a, vec_channels, vec_rows, row_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] =
              pack(addr_c, vec_channels, vec_pool_rows, pool_row_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_AVGPOOL_BWD: begin
          slot[IN_A] =
              pack(addr_a, vec_channels, vec_pool_rows, pool_row_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] = pack(addr_c, vec_channels, vec_rows, row_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        default: begin
          slot[IN_A]  = pack(addr_a, vec_channels, vec_rows, row_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[OUT_C] = pack(addr_c, vec_channels, vec_rows, row_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
      endcase
      if (is_pool && (!vec_rows_m1[0] || !vec_cols_m1_odd)) field_bad = 1'b1;
    end

    if (is_commit)
      slot[IN_A] = pack(
        cmd[QN_F_COMMIT_TAB_LSB+:AW], commit_entries, ONE_B, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0
      );
  end

endmodule
