// Command decode, static checks and operand hulls
//
// A command takes seven cycles from the queue to the scoreboard input, and the whole pipeline
// holds while that input is occupied. Every operand is described as base + a*b*c*d words (plus a
// row term for DMA), the products are formed over two stages of small multipliers, and the last
// word is checked against its region. Rules that depend on whether a step is open are left to the
// dispatch point.
module qn_cmd_decode (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         flush,
    input  wire         queue_valid,
    output wire         queue_pop,
    input  wire [145:0] queue_data,
    output wire         dec_valid,
    input  wire         dec_take,
    output reg  [127:0] dec_cmd,
    output reg  [ 15:0] dec_index,
    output reg          dec_marker,
    output reg          dec_decerr,
    output reg  [  1:0] dec_unit,
    output reg          dec_nop,
    output reg          dec_step,
    output reg          dec_commit,
    output reg          dec_master_load,
    output reg  [  7:0] dec_cause,
    output reg  [  3:0] dec_hull_valid,
    output reg  [ 51:0] dec_hull_lo,
    output reg  [ 51:0] dec_hull_hi,
    output wire         front_valid,
    output wire [ 15:0] front_index
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_causes.vh"

  localparam integer CMD_W = QN_CMD_W;
  localparam integer IDX_W = QN_RING_IDX_W;
  localparam integer AW = QN_SPAD_AW;
  localparam integer SLOTS = 4;

  // operand words = a*b*c*d, doubled when dbl, one less when sub1, plus the DMA row term when ext
  localparam integer SA_W = 11;
  localparam integer SB_W = 8;
  localparam integer SC_W = 5;
  localparam integer SD_W = 5;
  localparam integer AB_W = SA_W + SB_W;
  localparam integer CD_W = SC_W + SD_W;
  localparam integer PROD_W = AB_W + CD_W;
  localparam integer SAT_W = 14;
  localparam integer LAST_W = 18;
  localparam integer EXTRA_W = 15;
  localparam integer MSUM_W = 23;
  localparam integer MEM_W = QN_F_DMA_MEM_W;

  // class flags
  localparam integer C_DMA = 0;
  localparam integer C_LOAD = 1;
  localparam integer C_CVT = 2;
  localparam integer C_CONV = 3;
  localparam integer C_FC = 4;
  localparam integer C_VEC = 5;
  localparam integer C_POOL = 6;
  localparam integer C_STEP = 7;
  localparam integer C_COMMIT = 8;
  localparam integer C_NOP = 9;
  localparam integer C_KNOWN = 10;
  localparam integer CLASS_W = 11;

  localparam [31:0] DATA_LAST_U = QN_DATA_LAST;
  localparam [31:0] MASTER_LAST_U = QN_MASTER_LAST;
  localparam [31:0] MASTER_FIRST_U = QN_MASTER_FIRST;
  localparam [LAST_W-1:0] DATA_LIMIT = DATA_LAST_U[LAST_W-1:0];
  localparam [LAST_W-1:0] MASTER_LIMIT = MASTER_LAST_U[LAST_W-1:0];
  localparam [AW-1:0] MASTER_FIRST = MASTER_FIRST_U[AW-1:0];

  wire                  advance;

  // stage 1: queue head
  reg                   valid_s1;
  reg     [  CMD_W-1:0] cmd_s1;
  reg     [  IDX_W-1:0] index_s1;
  reg                   marker_s1;
  reg                   decerr_s1;

  wire    [        7:0] op_s1;
  reg     [CLASS_W-1:0] class_s1;
  wire    [        2:0] pad_s1;
  wire    [        2:0] pad_top_s1;
  wire    [        2:0] pad_bottom_s1;
  wire    [        2:0] pad_left_s1;
  wire    [        2:0] pad_right_s1;
  wire    [        8:0] out_rows_m1_s1;
  wire    [        8:0] out_cols_m1_s1;

  // stage 2: operand shapes
  reg                   valid_s2;
  reg     [  CMD_W-1:0] cmd_s2;
  reg     [  IDX_W-1:0] index_s2;
  reg                   marker_s2;
  reg                   decerr_s2;
  reg     [CLASS_W-1:0] class_s2;
  reg     [        6:0] out_rows_m1_s2;
  reg     [        3:0] out_cols_div8_s2;
  reg                   kernel_bad_s2;
  reg                   map_big_s2;

  wire    [        3:0] slot_valid_s2;
  wire    [       51:0] slot_base_s2;
  wire    [       43:0] slot_a_s2;
  wire    [       31:0] slot_b_s2;
  wire    [       19:0] slot_c_s2;
  wire    [       19:0] slot_d_s2;
  wire    [        3:0] slot_dbl_s2;
  wire    [        3:0] slot_sub1_s2;
  wire    [        3:0] slot_ext_s2;
  wire                  field_bad_s2;
  wire                  align_bad_s2;
  wire                  master_s2;

  // stage 3: first products
  reg                   valid_s3;
  reg     [  CMD_W-1:0] cmd_s3;
  reg     [  IDX_W-1:0] index_s3;
  reg                   marker_s3;
  reg                   decerr_s3;
  reg     [CLASS_W-1:0] class_s3;
  reg     [        3:0] slot_valid_s3;
  reg     [       51:0] slot_base_s3;
  reg     [       43:0] slot_a_s3;
  reg     [       31:0] slot_b_s3;
  reg     [       19:0] slot_c_s3;
  reg     [       19:0] slot_d_s3;
  reg     [        3:0] slot_dbl_s3;
  reg     [        3:0] slot_sub1_s3;
  reg     [        3:0] slot_ext_s3;
  reg                   opcode_bad_s3;
  reg                   kernel_bad_s3;
  reg                   align_bad_s3;
  reg                   field_bad_s3;
  reg                   master_s3;

  // stage 4: full products
  reg                   valid_s4;
  reg     [  CMD_W-1:0] cmd_s4;
  reg     [  IDX_W-1:0] index_s4;
  reg                   marker_s4;
  reg                   decerr_s4;
  reg     [CLASS_W-1:0] class_s4;
  reg     [     AW-1:0] base_s4          [0:SLOTS-1];
  reg     [        3:0] hull_s4;
  reg     [        3:0] dbl_s4;
  reg     [        3:0] sub1_s4;
  reg     [        3:0] ext_s4;
  reg     [   AB_W-1:0] ab_s4            [0:SLOTS-1];
  reg     [   CD_W-1:0] cd_s4            [0:SLOTS-1];
  reg     [EXTRA_W-1:0] extra_s4;
  reg     [       21:0] mem_plane_s4;
  reg     [       21:0] mem_row_s4;
  reg     [        6:0] mem_word_s4;
  reg                   opcode_bad_s4;
  reg                   kernel_bad_s4;
  reg                   align_bad_s4;
  reg                   field_bad_s4;
  reg                   master_s4;

  // stage 5: last words
  reg                   valid_s5;
  reg     [  CMD_W-1:0] cmd_s5;
  reg     [  IDX_W-1:0] index_s5;
  reg                   marker_s5;
  reg                   decerr_s5;
  reg     [CLASS_W-1:0] class_s5;
  reg     [     AW-1:0] base_s5          [0:SLOTS-1];
  reg     [        3:0] hull_s5;
  reg     [        3:0] sub1_s5;
  reg     [        3:0] ext_s5;
  reg     [        3:0] over_s5;
  reg     [    SAT_W:0] size_s5          [0:SLOTS-1];
  reg     [EXTRA_W-1:0] extra_s5;
  reg     [ MSUM_W-1:0] mem_sum_s5;
  reg                   opcode_bad_s5;
  reg                   kernel_bad_s5;
  reg                   align_bad_s5;
  reg                   field_bad_s5;
  reg                   master_s5;

  // stage 6: region checks
  reg                   valid_s6;
  reg     [  CMD_W-1:0] cmd_s6;
  reg     [  IDX_W-1:0] index_s6;
  reg                   marker_s6;
  reg                   decerr_s6;
  reg     [CLASS_W-1:0] class_s6;
  reg     [     AW-1:0] base_s6          [0:SLOTS-1];
  reg     [        3:0] hull_s6;
  reg     [        3:0] over_s6;
  reg     [ LAST_W-1:0] last_s6          [0:SLOTS-1];
  reg                   mem_bad_s6;
  reg                   opcode_bad_s6;
  reg                   kernel_bad_s6;
  reg                   align_bad_s6;
  reg                   field_bad_s6;
  reg                   master_s6;

  reg     [        3:0] spad_bad_s6;
  wire    [ LAST_W-1:0] limit_s6;
  wire    [        1:0] unit_s6;
  wire    [        7:0] cause_s6;

  reg                   valid_s6_out;

  integer               j;
  integer               k;

  assign advance = !(dec_valid && !dec_take);
  assign queue_pop = advance && !flush;
  assign dec_valid = valid_s6_out;

  // oldest command still in decode or the queue
  assign front_valid = valid_s6_out || valid_s6 || valid_s5 || valid_s4 || valid_s3 ||
      valid_s2 || valid_s1 || queue_valid;
  assign front_index = valid_s6_out ? dec_index : valid_s6 ? index_s6 : valid_s5 ? index_s5 :
      valid_s4 ? index_s4 : valid_s3 ? index_s3 : valid_s2 ? index_s2 : valid_s1 ? index_s1 :
      queue_data[IDX_W+1:2];

  // stage 1: classes and output map size
  assign op_s1 = cmd_s1[QN_F_OP_LSB+:QN_F_OP_W];
  assign pad_s1 = cmd_s1[QN_F_ARR_PAD_LSB+:QN_F_ARR_PAD_W];
  assign pad_top_s1 = cmd_s1[QN_F_ARR_EDGE_LSB+QN_EDGE_TOP] ? pad_s1 : 3'd0;
  assign pad_bottom_s1 = cmd_s1[QN_F_ARR_EDGE_LSB+QN_EDGE_BOTTOM] ? pad_s1 : 3'd0;
  assign pad_left_s1 = cmd_s1[QN_F_ARR_EDGE_LSB+QN_EDGE_LEFT] ? pad_s1 : 3'd0;
  assign pad_right_s1 = cmd_s1[QN_F_ARR_EDGE_LSB+QN_EDGE_RIGHT] ? pad_s1 : 3'd0;
  assign out_rows_m1_s1 = {3'd0, cmd_s1[QN_F_CONV_H_LSB+:QN_F_CONV_H_W]} + {6'd0, pad_top_s1} +
      {6'd0, pad_bottom_s1} - {5'd0, cmd_s1[QN_F_CONV_K_LSB+:QN_F_CONV_K_W]};
  assign out_cols_m1_s1 = {3'd0, cmd_s1[QN_F_CONV_W_LSB+:QN_F_CONV_W_W]} + {6'd0, pad_left_s1} +
      {6'd0, pad_right_s1} - {5'd0, cmd_s1[QN_F_CONV_K_LSB+:QN_F_CONV_K_W]};

  always @* begin
    class_s1 = {CLASS_W{1'b0}};
    case (op_s1)
      QN_OP_NOP: class_s1[C_NOP] = 1'b1;
      QN_OP_LOAD: class_s1[C_LOAD] = 1'b1;
      QN_OP_LOAD_CVT: class_s1[C_LOAD] = 1'b1;
      QN_OP_STORE, QN_OP_STORE_CVT: class_s1[C_DMA] = 1'b1;
      QN_OP_CONV_FWD, QN_OP_CONV_BWD, QN_OP_CONV_WGRAD: class_s1[C_CONV] = 1'b1;
      QN_OP_FC_FWD, QN_OP_FC_BWD, QN_OP_OUTER: class_s1[C_FC] = 1'b1;
      QN_OP_MAXPOOL, QN_OP_MAXPOOL_BWD, QN_OP_AVGPOOL, QN_OP_AVGPOOL_BWD: begin
        class_s1[C_VEC]  = 1'b1;
        class_s1[C_POOL] = 1'b1;
      end
      QN_OP_BIAS_ADD, QN_OP_BIAS_GRAD, QN_OP_RELU, QN_OP_RELU_BWD, QN_OP_SIGMOID,
          QN_OP_SIGMOID_BWD, QN_OP_MSE_GRAD, QN_OP_SCALE, QN_OP_CVT, QN_OP_ADD:
      class_s1[C_VEC] = 1'b1;
      QN_OP_STEP_BEGIN: class_s1[C_STEP] = 1'b1;
      QN_OP_COMMIT: class_s1[C_COMMIT] = 1'b1;
      default: ;
    endcase
    if (class_s1[C_LOAD]) class_s1[C_DMA] = 1'b1;
    if ((op_s1 == QN_OP_LOAD_CVT) || (op_s1 == QN_OP_STORE_CVT)) class_s1[C_CVT] = 1'b1;
    class_s1[C_KNOWN] = |class_s1;
  end

  // stage 2: operand shapes and static field checks
  qn_cmd_shape u_shape (
      .cmd          (cmd_s2),
      .is_dma       (class_s2[C_DMA]),
      .is_load      (class_s2[C_LOAD]),
      .is_cvt       (class_s2[C_CVT]),
      .is_conv      (class_s2[C_CONV]),
      .is_fc        (class_s2[C_FC]),
      .is_vec       (class_s2[C_VEC]),
      .is_pool      (class_s2[C_POOL]),
      .is_commit    (class_s2[C_COMMIT]),
      .out_rows_m1  (out_rows_m1_s2),
      .out_cols_div8(out_cols_div8_s2),
      .kernel_bad   (kernel_bad_s2),
      .map_big      (map_big_s2),
      .slot_valid   (slot_valid_s2),
      .slot_base    (slot_base_s2),
      .slot_a       (slot_a_s2),
      .slot_b       (slot_b_s2),
      .slot_c       (slot_c_s2),
      .slot_d       (slot_d_s2),
      .slot_dbl     (slot_dbl_s2),
      .slot_sub1    (slot_sub1_s2),
      .slot_ext     (slot_ext_s2),
      .field_bad    (field_bad_s2),
      .align_bad    (align_bad_s2),
      .master       (master_s2)
  );

  // stage 3: partial products
  wire [AB_W-1:0] ab_s3[0:SLOTS-1];
  wire [CD_W-1:0] cd_s3[0:SLOTS-1];

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_mul
      assign ab_s3[g] = slot_a_s3[g*SA_W+:SA_W] * slot_b_s3[g*SB_W+:SB_W];
      assign cd_s3[g] = slot_c_s3[g*SC_W+:SC_W] * slot_d_s3[g*SD_W+:SD_W];
    end
  endgenerate

  wire [5:0] dma_rows_m1_s3 = cmd_s3[QN_F_DMA_LEN1_LSB+:QN_F_DMA_LEN1_W];
  wire [5:0] dma_planes_m1_s3 = cmd_s3[QN_F_DMA_LEN2_LSB+:QN_F_DMA_LEN2_W];
  wire [5:0] dma_words_m1_s3 = cmd_s3[QN_F_DMA_LEN0_LSB+:QN_F_DMA_LEN0_W];
  wire [7:0] dma_row_stride_s3 = cmd_s3[QN_F_DMA_SSTR1_LSB+:QN_F_DMA_SSTR1_W];
  wire [15:0] mem_row_stride_s3 = cmd_s3[QN_F_DMA_MSTR1_LSB+:QN_F_DMA_MSTR1_W];
  wire [15:0] mem_plane_stride_s3 = cmd_s3[QN_F_DMA_MSTR2_LSB+:QN_F_DMA_MSTR2_W];
  wire [13:0] dma_row_term_s3 = dma_rows_m1_s3 * dma_row_stride_s3;
  wire [EXTRA_W-1:0] extra_s3 = {1'b0, dma_row_term_s3} + {9'd0, dma_words_m1_s3} +
      {{(EXTRA_W - 1) {1'b0}}, 1'b1};

  // stage 4: full products, saturated to the scratchpad range
  wire [PROD_W-1:0] prod_s4[0:SLOTS-1];
  wire [SAT_W:0] size_s4[0:SLOTS-1];
  wire [3:0] over_s4;

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_prod
      assign prod_s4[g] = ab_s4[g] * cd_s4[g];
      assign over_s4[g] = |prod_s4[g][PROD_W-1:SAT_W];
      assign size_s4[g] = dbl_s4[g] ? {prod_s4[g][SAT_W-1:0], 1'b0} : {1'b0, prod_s4[g][SAT_W-1:0]};
    end
  endgenerate

  wire [MSUM_W-1:0] mem_sum_s4 = {1'b0, mem_plane_s4} + {1'b0, mem_row_s4} +
      {{(MSUM_W - 7) {1'b0}}, mem_word_s4};

  // stage 5: last word of every slot, end of the memory range
  wire [LAST_W-1:0] last_s5[0:SLOTS-1];
  wire [MEM_W:0] mem_end_s5 = {1'b0, cmd_s5[QN_F_DMA_MEM_LSB+:MEM_W]} +
      {{(MEM_W + 1 - MSUM_W) {1'b0}}, mem_sum_s5};

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_last
      assign last_s5[g] = {{(LAST_W - AW) {1'b0}}, base_s5[g]} +
          {{(LAST_W - SAT_W - 1) {1'b0}}, size_s5[g]} +
          (ext_s5[g] ? {{(LAST_W - EXTRA_W) {1'b0}}, extra_s5} : {LAST_W{1'b0}}) -
          {{(LAST_W - 2) {1'b0}}, sub1_s5[g], !sub1_s5[g]};
    end
  endgenerate

  // stage 6: regions and cause
  assign limit_s6 = (class_s6[C_DMA] && (base_s6[0] >= MASTER_FIRST || base_s6[2] >= MASTER_FIRST))
      ? MASTER_LIMIT : DATA_LIMIT;

  always @* begin
    for (j = 0; j < SLOTS; j = j + 1)
    spad_bad_s6[j] = hull_s6[j] && (over_s6[j] || (last_s6[j] > limit_s6));
  end

  assign unit_s6 = class_s6[C_DMA] ? QN_UNIT_DMA : class_s6[C_CONV] || class_s6[C_FC] ?
      QN_UNIT_ARR : class_s6[C_VEC] ? QN_UNIT_VEC : QN_UNIT_UPD;
  assign cause_s6 = opcode_bad_s6 ? QN_CAUSE_OPCODE : (|spad_bad_s6) ? QN_CAUSE_SPAD_EXTENT :
      mem_bad_s6 ? QN_CAUSE_MEM_EXTENT : kernel_bad_s6 ? QN_CAUSE_KERNEL :
      align_bad_s6 ? QN_CAUSE_ALIGN : field_bad_s6 ? QN_CAUSE_FIELD : QN_CAUSE_NONE;

  // valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1     <= 1'b0;
      valid_s2     <= 1'b0;
      valid_s3     <= 1'b0;
      valid_s4     <= 1'b0;
      valid_s5     <= 1'b0;
      valid_s6     <= 1'b0;
      valid_s6_out <= 1'b0;
    end else if (flush) begin
      valid_s1     <= 1'b0;
      valid_s2     <= 1'b0;
      valid_s3     <= 1'b0;
      valid_s4     <= 1'b0;
      valid_s5     <= 1'b0;
      valid_s6     <= 1'b0;
      valid_s6_out <= 1'b0;
    end else if (advance) begin
      valid_s1     <= queue_valid;
      valid_s2     <= valid_s1;
      valid_s3     <= valid_s2;
      valid_s4     <= valid_s3;
      valid_s5     <= valid_s4;
      valid_s6     <= valid_s5;
      valid_s6_out <= valid_s6;
    end
  end

  // datapath
  always @(posedge clk) begin
    if (advance) begin
      {cmd_s1, index_s1, marker_s1, decerr_s1} <= queue_data;

      cmd_s2 <= cmd_s1;
      index_s2 <= index_s1;
      marker_s2 <= marker_s1;
      decerr_s2 <= decerr_s1;
      class_s2 <= class_s1;
      out_rows_m1_s2 <= out_rows_m1_s1[8] ? 7'd0 : out_rows_m1_s1[6:0];
      out_cols_div8_s2 <= out_cols_m1_s1[8] ? 4'd0 : out_cols_m1_s1[6:3];
      kernel_bad_s2 <= class_s1[C_CONV] && (out_rows_m1_s1[8] || out_cols_m1_s1[8]);
      map_big_s2 <= (!out_rows_m1_s1[8] && (out_rows_m1_s1[7:0] > 8'd63)) ||
          (!out_cols_m1_s1[8] && (out_cols_m1_s1[7:0] > 8'd63));

      cmd_s3 <= cmd_s2;
      index_s3 <= index_s2;
      marker_s3 <= marker_s2;
      decerr_s3 <= decerr_s2;
      class_s3 <= class_s2;
      slot_valid_s3 <= slot_valid_s2;
      slot_base_s3 <= slot_base_s2;
      slot_a_s3 <= slot_a_s2;
      slot_b_s3 <= slot_b_s2;
      slot_c_s3 <= slot_c_s2;
      slot_d_s3 <= slot_d_s2;
      slot_dbl_s3 <= slot_dbl_s2;
      slot_sub1_s3 <= slot_sub1_s2;
      slot_ext_s3 <= slot_ext_s2;
      opcode_bad_s3 <= !class_s2[C_KNOWN];
      kernel_bad_s3 <= kernel_bad_s2;
      align_bad_s3 <= align_bad_s2;
      field_bad_s3 <= field_bad_s2;
      master_s3 <= class_s2[C_LOAD] && master_s2;

      cmd_s4 <= cmd_s3;
      index_s4 <= index_s3;
      marker_s4 <= marker_s3;
      decerr_s4 <= decerr_s3;
      class_s4 <= class_s3;
      for (k = 0; k < SLOTS; k = k + 1) begin
        base_s4[k] <= slot_base_s3[k*AW+:AW];
        ab_s4[k]   <= ab_s3[k];
        cd_s4[k]   <= cd_s3[k];
      end
      hull_s4 <= slot_valid_s3;
      dbl_s4 <= slot_dbl_s3;
      sub1_s4 <= slot_sub1_s3;
      ext_s4 <= slot_ext_s3;
      extra_s4 <= extra_s3;
      mem_plane_s4 <= dma_planes_m1_s3 * mem_plane_stride_s3;
      mem_row_s4 <= dma_rows_m1_s3 * mem_row_stride_s3;
      mem_word_s4 <= class_s3[C_CVT] ? {dma_words_m1_s3, 1'b1} : {1'b0, dma_words_m1_s3};
      opcode_bad_s4 <= opcode_bad_s3;
      kernel_bad_s4 <= kernel_bad_s3;
      align_bad_s4 <= align_bad_s3;
      field_bad_s4 <= field_bad_s3;
      master_s4 <= master_s3;

      cmd_s5 <= cmd_s4;
      index_s5 <= index_s4;
      marker_s5 <= marker_s4;
      decerr_s5 <= decerr_s4;
      class_s5 <= class_s4;
      for (k = 0; k < SLOTS; k = k + 1) begin
        base_s5[k] <= base_s4[k];
        size_s5[k] <= size_s4[k];
      end
      hull_s5 <= hull_s4;
      sub1_s5 <= sub1_s4;
      ext_s5 <= ext_s4;
      over_s5 <= over_s4 & hull_s4;
      extra_s5 <= extra_s4;
      mem_sum_s5 <= mem_sum_s4;
      opcode_bad_s5 <= opcode_bad_s4;
      kernel_bad_s5 <= kernel_bad_s4;
      align_bad_s5 <= align_bad_s4;
      field_bad_s5 <= field_bad_s4;
      master_s5 <= master_s4;

      cmd_s6 <= cmd_s5;
      index_s6 <= index_s5;
      marker_s6 <= marker_s5;
      decerr_s6 <= decerr_s5;
      class_s6 <= class_s5;
      for (k = 0; k < SLOTS; k = k + 1) begin
        base_s6[k] <= base_s5[k];
        last_s6[k] <= last_s5[k];
      end
      hull_s6 <= hull_s5;
      over_s6 <= over_s5;
      mem_bad_s6 <= class_s5[C_DMA] && mem_end_s5[MEM_W];
      opcode_bad_s6 <= opcode_bad_s5;
      kernel_bad_s6 <= kernel_bad_s5;
      align_bad_s6 <= align_bad_s5;
      field_bad_s6 <= field_bad_s5;
      master_s6 <= master_s5;

      dec_cmd <= cmd_s6;
      dec_index <= index_s6;
      dec_marker <= marker_s6;
      dec_decerr <= decerr_s6;
      dec_unit <= unit_s6;
      dec_nop <= class_s6[C_NOP];
      dec_step <= class_s6[C_STEP];
      dec_commit <= class_s6[C_COMMIT];
      dec_master_load <= master_s6;
      dec_cause <= cause_s6;
      dec_hull_valid <= hull_s6;
      for (k = 0; k < SLOTS; k = k + 1) begin
        dec_hull_lo[k*AW+:AW] <= base_s6[k];
        dec_hull_hi[k*AW+:AW] <= last_s6[k][AW-1:0];
      end
    end
  end

endmodule
