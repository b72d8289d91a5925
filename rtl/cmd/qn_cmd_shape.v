// Operand shapes and static field checks of one command
module qn_cmd_shape (
    input  wire [127:0] cmd,
    input  wire         is_dma,
    input  wire         is_load,
    input  wire         is_cvt,
    input  wire         is_conv,
    input  wire         is_fc,
    input  wire         is_vec,
    input  wire         is_pool,
    input  wire         is_commit,
    input  wire [  6:0] out_rows_m1,
    input  wire [  3:0] out_cols_div8,
    input  wire         kernel_bad,
    input  wire         map_big,
    output wire [  3:0] slot_valid,
    output wire [ 51:0] slot_base,
    output wire [ 43:0] slot_a,
    output wire [ 31:0] slot_b,
    output wire [ 19:0] slot_c,
    output wire [ 19:0] slot_d,
    output wire [  3:0] slot_dbl,
    output wire [  3:0] slot_sub1,
    output wire [  3:0] slot_ext,
    output reg          field_bad,
    output wire         align_bad,
    output wire         master
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam integer AW = QN_SPAD_AW;
  localparam integer SLOTS = 4;

  // operand words = a*b*c*d, doubled when dbl, one less when sub1, plus the DMA row term when ext
  localparam integer SA_W = 11;
  localparam integer SB_W = 8;
  localparam integer SC_W = 5;
  localparam integer SD_W = 5;
  localparam integer S_BASE = 0;
  localparam integer S_A = S_BASE + AW;
  localparam integer S_B = S_A + SA_W;
  localparam integer S_C = S_B + SB_W;
  localparam integer S_D = S_C + SC_W;
  localparam integer S_DBL = S_D + SD_W;
  localparam integer S_SUB1 = S_DBL + 1;
  localparam integer S_EXT = S_SUB1 + 1;
  localparam integer S_VALID = S_EXT + 1;
  localparam integer SLOT_W = S_VALID + 1;

  // field widths, counts one wider than their minus-one fields
  localparam integer WORD8_LSB = 3;
  localparam integer WORD16_LSB = 4;
  localparam integer CH_W = QN_F_CONV_CIN_W + 1;
  localparam integer ROWS_W = QN_F_CONV_H_W + 1;
  localparam integer K_W = QN_F_CONV_K_W + 1;
  localparam integer TILES_W = QN_F_CONV_COUT_W - WORD16_LSB + 1;
  localparam integer CONV_COLS16_W = QN_F_CONV_W_W - WORD16_LSB;
  localparam integer IN_WORDS_W = CONV_COLS16_W + 1;
  localparam integer OUT_COLS8_W = 4;
  localparam integer IMG_W = QN_F_FC_IMG_W + 1;
  localparam integer FC_IN8_W = QN_F_FC_IN_W - WORD8_LSB;
  localparam integer VEC_COLS8_W = QN_F_VEC_W_W - WORD8_LSB;

  localparam [QN_F_FC_OUT_W-1:0] BWD_OUT_LAST = 10'd15;
  localparam [QN_F_DMA_FMT_W-1:0] FMT_RESERVED = 2'd3;
  localparam [SB_W-1:0] ONE_B = 1;
  localparam [SC_W-1:0] ONE_C = 1;
  localparam [SD_W-1:0] ONE_D = 1;

  localparam [31:0] MASTER_FIRST_U = QN_MASTER_FIRST;
  localparam [AW-1:0] MASTER_FIRST = MASTER_FIRST_U[AW-1:0];

  function [SLOT_W-1:0] pack;
    input [AW-1:0] base;
    input [SA_W-1:0] a;
    input [SB_W-1:0] b;
    input [SC_W-1:0] c;
    input [SD_W-1:0] d;
    input dbl;
    input sub1;
    input ext;
    begin
      pack = {1'b1, ext, sub1, dbl, d, c, b, a, base};
    end
  endfunction

  reg     [        SLOT_W-1:0] slot[0:SLOTS-1];
  wire    [     QN_F_OP_W-1:0] op;
  wire    [QN_F_ARR_PAD_W-1:0] pad;

  integer                      k;

  assign op  = cmd[QN_F_OP_LSB+:QN_F_OP_W];
  assign pad = cmd[QN_F_ARR_PAD_LSB+:QN_F_ARR_PAD_W];

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      assign slot_valid[g] = slot[g][S_VALID];
      assign slot_base[g*AW+:AW] = slot[g][S_BASE+:AW];
      assign slot_a[g*SA_W+:SA_W] = slot[g][S_A+:SA_W];
      assign slot_b[g*SB_W+:SB_W] = slot[g][S_B+:SB_W];
      assign slot_c[g*SC_W+:SC_W] = slot[g][S_C+:SC_W];
      assign slot_d[g*SD_W+:SD_W] = slot[g][S_D+:SD_W];
      assign slot_dbl[g] = slot[g][S_DBL];
      assign slot_sub1[g] = slot[g][S_SUB1];
      assign slot_ext[g] = slot[g][S_EXT];
    end
  endgenerate

  // field values
  wire [AW-1:0] addr_a = cmd[QN_F_ARR_A_LSB+:AW];
  wire [AW-1:0] addr_b = cmd[QN_F_ARR_B_LSB+:AW];
  wire [AW-1:0] addr_c = cmd[QN_F_ARR_C_LSB+:AW];
  wire [AW-1:0] dma_spad = cmd[QN_F_DMA_SPAD_LSB+:AW];
  wire [QN_F_DMA_FMT_W-1:0] dma_fmt = cmd[QN_F_DMA_FMT_LSB+:QN_F_DMA_FMT_W];

  wire [CH_W-1:0] conv_cin = {1'b0, cmd[QN_F_CONV_CIN_LSB+:QN_F_CONV_CIN_W]} + 1'b1;
  wire [QN_F_CONV_COUT_W-1:0] conv_cout_m1 = cmd[QN_F_CONV_COUT_LSB+:QN_F_CONV_COUT_W];
  wire [CH_W-1:0] conv_cout = {1'b0, conv_cout_m1} + 1'b1;
  wire [TILES_W-1:0] conv_tiles = {1'b0, conv_cout_m1[QN_F_CONV_COUT_W-1:WORD16_LSB]} + 1'b1;
  wire [QN_F_CONV_H_W-1:0] conv_rows_m1 = cmd[QN_F_CONV_H_LSB+:QN_F_CONV_H_W];
  wire [CONV_COLS16_W-1:0] conv_cols_div16 = cmd[QN_F_CONV_W_LSB+WORD16_LSB+:CONV_COLS16_W];
  wire [ROWS_W-1:0] conv_rows = {1'b0, conv_rows_m1} + 1'b1;
  wire [QN_F_CONV_K_W-1:0] conv_k_m1 = cmd[QN_F_CONV_K_LSB+:QN_F_CONV_K_W];
  wire [K_W-1:0] conv_k = {1'b0, conv_k_m1} + 1'b1;
  wire [IN_WORDS_W-1:0] conv_in_words = {1'b0, conv_cols_div16} + 1'b1;
  wire [ROWS_W-1:0] conv_out_rows = out_rows_m1 + 1'b1;
  wire [OUT_COLS8_W-1:0] conv_out_words16 = {1'b0, out_cols_div8[OUT_COLS8_W-1:1]} + 1'b1;
  wire [SC_W-1:0] conv_out_words8 = {1'b0, out_cols_div8} + 1'b1;
  wire arr_fp32 = cmd[QN_F_ARR_FP32];
  wire arr_acc = cmd[QN_F_ARR_ACC];
  wire [SC_W-1:0] conv_out_words = arr_fp32 ? conv_out_words8 : {1'b0, conv_out_words16};

  wire [IMG_W-1:0] fc_img = {1'b0, cmd[QN_F_FC_IMG_LSB+:QN_F_FC_IMG_W]} + 1'b1;
  wire [FC_IN8_W-1:0] fc_in_div8 = cmd[QN_F_FC_IN_LSB+WORD8_LSB+:FC_IN8_W];
  wire [QN_F_FC_OUT_W-1:0] fc_out_m1 = cmd[QN_F_FC_OUT_LSB+:QN_F_FC_OUT_W];
  wire [SA_W-1:0] fc_out = {1'b0, fc_out_m1} + 1'b1;
  wire [SB_W-1:0] fc_in16 = {{(SB_W - FC_IN8_W + 1) {1'b0}}, fc_in_div8[FC_IN8_W-1:1]} + 1'b1;
  wire [SB_W-1:0] fc_in8 = {{(SB_W - FC_IN8_W) {1'b0}}, fc_in_div8} + 1'b1;
  wire [SB_W-1:0] fc_out16 = {{(SB_W - QN_F_FC_OUT_W + WORD16_LSB) {1'b0}},
                              fc_out_m1[QN_F_FC_OUT_W-1:WORD16_LSB]} + 1'b1;
  wire [SB_W-1:0] fc_out8 = {{(SB_W - QN_F_FC_OUT_W + WORD8_LSB) {1'b0}},
                             fc_out_m1[QN_F_FC_OUT_W-1:WORD8_LSB]} + 1'b1;

  wire [QN_F_VEC_CH_W-1:0] vec_ch_m1 = cmd[QN_F_VEC_CH_LSB+:QN_F_VEC_CH_W];
  wire [SA_W-1:0] vec_ch = {{(SA_W - QN_F_VEC_CH_W) {1'b0}}, vec_ch_m1} + 1'b1;
  wire [QN_F_VEC_H_W-1:0] vec_rows_m1 = cmd[QN_F_VEC_H_LSB+:QN_F_VEC_H_W];
  wire vec_cols_odd_m1 = cmd[QN_F_VEC_W_LSB];
  wire [VEC_COLS8_W-1:0] vec_cols_div8 = cmd[QN_F_VEC_W_LSB+WORD8_LSB+:VEC_COLS8_W];
  wire [SB_W-1:0] vec_rows = {{(SB_W - QN_F_VEC_H_W) {1'b0}}, vec_rows_m1} + 1'b1;
  // pooled sizes round up, so an odd (malformed) map still has a range to check
  wire [SB_W-1:0] vec_pool_rows = {{(SB_W - QN_F_VEC_H_W + 1) {1'b0}},
                                   vec_rows_m1[QN_F_VEC_H_W-1:1]} + 1'b1;
  wire fp32_a = cmd[QN_F_VEC_A_FP32];
  wire fp32_b = cmd[QN_F_VEC_B_FP32];
  wire fp32_c = cmd[QN_F_VEC_C_FP32];
  wire [SC_W-1:0] vec_words16 = {{(SC_W - VEC_COLS8_W + 1) {1'b0}},
                                 vec_cols_div8[VEC_COLS8_W-1:1]} + 1'b1;
  wire [SC_W-1:0] vec_words8 = {{(SC_W - VEC_COLS8_W) {1'b0}}, vec_cols_div8} + 1'b1;
  wire [SC_W-1:0] pool_words16 = {{(SC_W - VEC_COLS8_W + 2) {1'b0}},
                                  vec_cols_div8[VEC_COLS8_W-1:2]} + 1'b1;
  wire [SC_W-1:0] pool_words8 = {{(SC_W - VEC_COLS8_W + 1) {1'b0}},
                                 vec_cols_div8[VEC_COLS8_W-1:1]} + 1'b1;
  wire [SA_W-1:0] vec_bias16 = {{(SA_W - QN_F_VEC_CH_W + WORD16_LSB) {1'b0}},
                                vec_ch_m1[QN_F_VEC_CH_W-1:WORD16_LSB]} + 1'b1;
  wire [SA_W-1:0] vec_bias8 = {{(SA_W - QN_F_VEC_CH_W + WORD8_LSB) {1'b0}},
                               vec_ch_m1[QN_F_VEC_CH_W-1:WORD8_LSB]} + 1'b1;
  wire [SC_W-1:0] map_words_a = fp32_a ? vec_words8 : vec_words16;
  wire [SC_W-1:0] map_words_b = fp32_b ? vec_words8 : vec_words16;
  wire [SC_W-1:0] map_words_c = fp32_c ? vec_words8 : vec_words16;
  wire [SC_W-1:0] pool_words_a = fp32_a ? pool_words8 : pool_words16;
  wire [SC_W-1:0] pool_words_c = fp32_c ? pool_words8 : pool_words16;

  wire [QN_F_DMA_SSTR2_W-1:0] dma_plane_stride = cmd[QN_F_DMA_SSTR2_LSB+:QN_F_DMA_SSTR2_W];
  wire [QN_F_DMA_LEN2_W-1:0] dma_planes_m1 = cmd[QN_F_DMA_LEN2_LSB+:QN_F_DMA_LEN2_W];
  wire [QN_F_COMMIT_CNT_W-1:0] commit_entries_m1 = cmd[QN_F_COMMIT_CNT_LSB+:QN_F_COMMIT_CNT_W];

  assign master = dma_spad >= MASTER_FIRST;
  assign align_bad = is_cvt && (cmd[QN_F_DMA_MEM_LSB] ||
      cmd[QN_F_DMA_MSTR1_LSB] || cmd[QN_F_DMA_MSTR2_LSB]);

  always @* begin
    for (k = 0; k < SLOTS; k = k + 1) slot[k] = {SLOT_W{1'b0}};
    field_bad = 1'b0;

    // slots 0 and 1 are read, slots 2 and 3 written
    if (is_dma) begin
      if (is_load)
        slot[2] = pack(
          dma_spad,
          {
            {(SA_W - QN_F_DMA_SSTR2_W) {1'b0}}, dma_plane_stride
          },
          {
            {(SB_W - QN_F_DMA_LEN2_W) {1'b0}}, dma_planes_m1
          },
          ONE_C,
          ONE_D,
          1'b0,
          1'b0,
          1'b1
        );
      else
        slot[0] = pack(
          dma_spad,
          {
            {(SA_W - QN_F_DMA_SSTR2_W) {1'b0}}, dma_plane_stride
          },
          {
            {(SB_W - QN_F_DMA_LEN2_W) {1'b0}}, dma_planes_m1
          },
          ONE_C,
          ONE_D,
          1'b0,
          1'b0,
          1'b1
        );
      if (is_load) begin
        if (dma_fmt == FMT_RESERVED) field_bad = 1'b1;
        if (is_cvt && (dma_fmt != QN_FMT_BF16)) field_bad = 1'b1;
        if (master && ((dma_fmt != QN_FMT_FP32) || is_cvt)) field_bad = 1'b1;
      end
    end

    if (is_conv) begin
      case (op)
        QN_OP_CONV_FWD: begin
          slot[0] = pack(
            addr_a,
            {
              {(SA_W - CH_W) {1'b0}}, conv_cin
            },
            {
              {(SB_W - ROWS_W) {1'b0}}, conv_rows
            },
            {
              {(SC_W - IN_WORDS_W) {1'b0}}, conv_in_words
            },
            ONE_D,
            1'b0,
            1'b0,
            1'b0
          );
          slot[2] = pack(
            addr_c,
            {
              {(SA_W - CH_W) {1'b0}}, conv_cout
            },
            {
              {(SB_W - ROWS_W) {1'b0}}, conv_out_rows
            },
            conv_out_words,
            ONE_D,
            1'b0,
            1'b0,
            1'b0
          );
        end
        QN_OP_CONV_BWD: begin
          slot[0] = pack(
            addr_a,
            {
              {(SA_W - CH_W) {1'b0}}, conv_cout
            },
            {
              {(SB_W - ROWS_W) {1'b0}}, conv_rows
            },
            {
              {(SC_W - IN_WORDS_W) {1'b0}}, conv_in_words
            },
            ONE_D,
            1'b0,
            1'b0,
            1'b0
          );
          slot[2] = pack(
            addr_c,
            {
              {(SA_W - CH_W) {1'b0}}, conv_cin
            },
            {
              {(SB_W - ROWS_W) {1'b0}}, conv_out_rows
            },
            conv_out_words,
            ONE_D,
            1'b0,
            1'b0,
            1'b0
          );
        end
        default: begin
          slot[0] = pack(
            addr_a,
            {
              {(SA_W - CH_W) {1'b0}}, conv_cin
            },
            {
              {(SB_W - ROWS_W) {1'b0}}, conv_rows
            },
            {
              {(SC_W - IN_WORDS_W) {1'b0}}, conv_in_words
            },
            ONE_D,
            1'b0,
            1'b0,
            1'b0
          );
          slot[1] = pack(
            addr_b,
            {
              {(SA_W - CH_W) {1'b0}}, conv_cout
            },
            {
              {(SB_W - ROWS_W) {1'b0}}, conv_out_rows
            },
            {
              {(SC_W - OUT_COLS8_W) {1'b0}}, conv_out_words16
            },
            ONE_D,
            1'b0,
            1'b0,
            1'b0
          );
          // FP32 gradient words come in pairs. The odd word of the last pair is written as +0
          // when the last tile holds at most 8 output channels, so it stays in the range.
          slot[2] = pack(
            addr_c,
            {
              {(SA_W - TILES_W) {1'b0}}, conv_tiles
            },
            {
              {(SB_W - CH_W) {1'b0}}, conv_cin
            },
            conv_k,
            conv_k,
            1'b1,
            1'b0,
            1'b0
          );
        end
      endcase
      if (op != QN_OP_CONV_WGRAD)
        slot[1] = pack(
          addr_b,
          {
            {(SA_W - TILES_W) {1'b0}}, conv_tiles
          },
          {
            {(SB_W - CH_W) {1'b0}}, conv_cin
          },
          conv_k,
          conv_k,
          1'b0,
          1'b0,
          1'b0
        );
      // an output map with no rows or columns has no range to check
      if (kernel_bad) begin
        if (op == QN_OP_CONV_WGRAD) slot[1] = {SLOT_W{1'b0}};
        else slot[2] = {SLOT_W{1'b0}};
      end
      if ({1'b0, pad} > conv_k_m1) field_bad = 1'b1;
      if (map_big) field_bad = 1'b1;
    end

    if (is_fc) begin
      case (op)
        QN_OP_FC_FWD: begin
          slot[0] = pack(addr_a, fc_out, fc_in16, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[1] = pack(addr_b, {{(SA_W - IMG_W) {1'b0}}, fc_img}, fc_in16, ONE_C, ONE_D, 1'b0,
                         1'b0, 1'b0);
          slot[2] = pack(
            addr_c,
            {
              {(SA_W - IMG_W) {1'b0}}, fc_img
            },
            arr_fp32 ? fc_out8 : fc_out16,
            ONE_C,
            ONE_D,
            1'b0,
            1'b0,
            1'b0
          );
        end
        QN_OP_FC_BWD: begin
          slot[0] = pack(addr_a, fc_out, fc_in16, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[1] = pack(addr_b, {{(SA_W - IMG_W) {1'b0}}, fc_img}, fc_out16, ONE_C, ONE_D, 1'b0,
                         1'b0, 1'b0);
          slot[2] = pack(
            addr_c,
            {
              {(SA_W - IMG_W) {1'b0}}, fc_img
            },
            arr_fp32 ? fc_in8 : fc_in16,
            ONE_C,
            ONE_D,
            1'b0,
            1'b0,
            1'b0
          );
          if (fc_out_m1 > BWD_OUT_LAST) field_bad = 1'b1;
        end
        default: begin
          slot[0] = pack(addr_a, {{(SA_W - IMG_W) {1'b0}}, fc_img}, fc_out16, ONE_C, ONE_D, 1'b0,
                         1'b0, 1'b0);
          slot[1] = pack(addr_b, {{(SA_W - IMG_W) {1'b0}}, fc_img}, fc_in16, ONE_C, ONE_D, 1'b0,
                         1'b0, 1'b0);
          slot[2] = pack(addr_c, fc_out, fc_in8, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
        end
      endcase
      if ((op != QN_OP_OUTER) && arr_acc && !arr_fp32) field_bad = 1'b1;
    end

    if (is_vec) begin
      case (op)
        QN_OP_BIAS_ADD: begin
          slot[0] = pack(addr_a, vec_ch, vec_rows, map_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[1] =
              pack(addr_b, fp32_b ? vec_bias8 : vec_bias16, ONE_B, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[2] = pack(addr_c, vec_ch, vec_rows, map_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_BIAS_GRAD: begin
          slot[0] = pack(addr_a, vec_ch, vec_rows, map_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[1] =
              pack(addr_b, fp32_b ? vec_bias8 : vec_bias16, ONE_B, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[2] =
              pack(addr_c, fp32_c ? vec_bias8 : vec_bias16, ONE_B, ONE_C, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_RELU_BWD, QN_OP_SIGMOID_BWD, QN_OP_MSE_GRAD, QN_OP_ADD: begin
          slot[0] = pack(addr_a, vec_ch, vec_rows, map_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[1] = pack(addr_b, vec_ch, vec_rows, map_words_b, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[2] = pack(addr_c, vec_ch, vec_rows, map_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_MAXPOOL: begin
          slot[0] = pack(addr_a, vec_ch, vec_rows, map_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[2] = pack(addr_c, vec_ch, vec_pool_rows, pool_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[3] = pack(addr_b, vec_ch, vec_pool_rows, pool_words16, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_MAXPOOL_BWD: begin
          slot[0] = pack(addr_a, vec_ch, vec_pool_rows, pool_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[1] = pack(addr_b, vec_ch, vec_pool_rows, pool_words16, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[2] = pack(addr_c, vec_ch, vec_rows, map_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_AVGPOOL: begin
          slot[0] = pack(addr_a, vec_ch, vec_rows, map_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[2] = pack(addr_c, vec_ch, vec_pool_rows, pool_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        QN_OP_AVGPOOL_BWD: begin
          slot[0] = pack(addr_a, vec_ch, vec_pool_rows, pool_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[2] = pack(addr_c, vec_ch, vec_rows, map_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
        default: begin
          slot[0] = pack(addr_a, vec_ch, vec_rows, map_words_a, ONE_D, 1'b0, 1'b0, 1'b0);
          slot[2] = pack(addr_c, vec_ch, vec_rows, map_words_c, ONE_D, 1'b0, 1'b0, 1'b0);
        end
      endcase
      if (is_pool && (!vec_rows_m1[0] || !vec_cols_odd_m1)) field_bad = 1'b1;
    end

    if (is_commit)
      slot[0] = pack(
        cmd[QN_F_COMMIT_TAB_LSB+:AW],
        {{(SA_W - QN_F_COMMIT_CNT_W) {1'b0}}, commit_entries_m1} + 1'b1,
        ONE_B,
        ONE_C,
        ONE_D,
        1'b0,
        1'b0,
        1'b0
      );
  end

endmodule
