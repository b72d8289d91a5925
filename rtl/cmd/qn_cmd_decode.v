// Command decode, static checks and operand hulls
//
// A command takes seven cycles from the queue to the scoreboard input, and the whole pipeline
// holds while that input is occupied. Every operand is described as base + a*b*c*d words (plus a
// row term for DMA), the products are formed over two stages of small multipliers, and the last
// word is checked against its region. Rules that depend on whether a step is open are left to the
// dispatch point.
module qn_cmd_decode (
    clk,
    rst_n,
    flush,
    queue_valid,
    queue_pop,
    queue_data,
    decode_valid,
    decode_take,
    decode_cmd,
    decode_index,
    decode_marker,
    decode_decerr,
    decode_unit,
    decode_nop,
    decode_step,
    decode_commit,
    decode_master_load,
    decode_cause,
    decode_hull_valid,
    decode_hull_lo,
    decode_hull_hi,
    front_valid,
    front_index
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_causes.vh"
  `include "qn_cmd.vh"

  localparam integer AW = QN_SPAD_AW;
  localparam integer A_W = QN_FACTOR_A_W;
  localparam integer B_W = QN_FACTOR_B_W;
  localparam integer C_W = QN_FACTOR_C_W;
  localparam integer D_W = QN_FACTOR_D_W;
  localparam integer AB_W = A_W + B_W;
  localparam integer CD_W = C_W + D_W;
  localparam integer PRODUCT_W = AB_W + CD_W;

  // Products saturate at twice the scratchpad size. A size is one bit wider for doubling, and the
  // last word leaves room for base, size and DMA row term without wrapping.
  localparam integer SATURATE_W = AW + 1;
  localparam integer SIZE_W = SATURATE_W + 1;
  localparam integer LAST_W = SIZE_W + 3;

  // DMA row term and memory span
  localparam integer ROW_PRODUCT_W = QN_F_DMA_LEN1_W + QN_F_DMA_SSTR1_W;
  localparam integer ROW_TERM_W = ROW_PRODUCT_W + 1;
  localparam integer MEM_PRODUCT_W = QN_F_DMA_LEN2_W + QN_F_DMA_MSTR2_W;
  localparam integer MEM_WORD_W = QN_F_DMA_LEN0_W + 1;
  localparam integer MEM_SUM_W = MEM_PRODUCT_W + 1;
  localparam integer MEM_W = QN_F_DMA_MEM_W;

  // output map size, signed so that a kernel larger than the padded map shows as negative
  localparam integer MAP_DIFF_W = QN_F_CONV_H_W + QN_F_ARR_PAD_W;
  localparam integer MAP_SIGN = MAP_DIFF_W - 1;
  localparam integer OUT_ROWS_W = QN_F_CONV_H_W + 1;
  localparam integer OUT_COLS8_W = QN_F_CONV_W_W + 1 - QN_FP32_LANES_LOG2;
  localparam [MAP_SIGN-1:0] ROWS_LAST = (1 << QN_F_CONV_H_W) - 1;
  localparam [MAP_SIGN-1:0] COLS_LAST = (1 << QN_F_CONV_W_W) - 1;

  // class flags
  localparam integer CLASS_DMA = 0;
  localparam integer CLASS_LOAD = 1;
  localparam integer CLASS_CVT = 2;
  localparam integer CLASS_CONV = 3;
  localparam integer CLASS_FC = 4;
  localparam integer CLASS_VEC = 5;
  localparam integer CLASS_POOL = 6;
  localparam integer CLASS_STEP = 7;
  localparam integer CLASS_COMMIT = 8;
  localparam integer CLASS_NOP = 9;
  localparam integer CLASS_KNOWN = 10;
  localparam integer CLASS_W = 11;

  localparam [31:0] DATA_LAST_U = QN_DATA_LAST;
  localparam [31:0] MASTER_LAST_U = QN_MASTER_LAST;
  localparam [31:0] MASTER_FIRST_U = QN_MASTER_FIRST;
  localparam [LAST_W-1:0] DATA_LIMIT = DATA_LAST_U[LAST_W-1:0];
  localparam [LAST_W-1:0] MASTER_LIMIT = MASTER_LAST_U[LAST_W-1:0];
  localparam [AW-1:0] MASTER_FIRST = MASTER_FIRST_U[AW-1:0];

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire queue_valid;
  output wire queue_pop;
  input wire [QN_CMDQ_ENTRY_W-1:0] queue_data;
  output wire decode_valid;
  input wire decode_take;
  output reg [QN_CMD_W-1:0] decode_cmd;
  output reg [QN_RING_IDX_W-1:0] decode_index;
  output reg decode_marker;
  output reg decode_decerr;
  output reg [QN_UNIT_W-1:0] decode_unit;
  output reg decode_nop;
  output reg decode_step;
  output reg decode_commit;
  output reg decode_master_load;
  output reg [QN_CAUSE_W-1:0] decode_cause;
  output reg [QN_HULLS-1:0] decode_hull_valid;
  output reg [QN_HULLS_W-1:0] decode_hull_lo;
  output reg [QN_HULLS_W-1:0] decode_hull_hi;
  output wire front_valid;
  output wire [QN_RING_IDX_W-1:0] front_index;

  wire                         advance;

  // stage 1: queue head
  reg                          valid_s1;
  reg     [      QN_CMD_W-1:0] cmd_s1;
  reg     [ QN_RING_IDX_W-1:0] index_s1;
  reg                          marker_s1;
  reg                          decerr_s1;

  wire    [     QN_F_OP_W-1:0] op_s1;
  reg     [       CLASS_W-1:0] class_s1;
  wire    [QN_F_ARR_PAD_W-1:0] pad_s1;
  wire    [QN_F_ARR_PAD_W-1:0] pad_top_s1;
  wire    [QN_F_ARR_PAD_W-1:0] pad_bottom_s1;
  wire    [QN_F_ARR_PAD_W-1:0] pad_left_s1;
  wire    [QN_F_ARR_PAD_W-1:0] pad_right_s1;
  wire    [    MAP_DIFF_W-1:0] out_rows_m1_s1;
  wire    [    MAP_DIFF_W-1:0] out_cols_m1_s1;

  // stage 2: operand shapes
  reg                          valid_s2;
  reg     [      QN_CMD_W-1:0] cmd_s2;
  reg     [ QN_RING_IDX_W-1:0] index_s2;
  reg                          marker_s2;
  reg                          decerr_s2;
  reg     [       CLASS_W-1:0] class_s2;
  reg     [    OUT_ROWS_W-1:0] out_rows_m1_s2;
  reg     [   OUT_COLS8_W-1:0] out_cols_m1_div8_s2;
  reg                          kernel_bad_s2;
  reg                          map_big_s2;

  wire    [      QN_HULLS-1:0] slot_valid_s2;
  wire    [    QN_HULLS_W-1:0] slot_base_s2;
  wire    [  QN_HULLS*A_W-1:0] slot_a_s2;
  wire    [  QN_HULLS*B_W-1:0] slot_b_s2;
  wire    [  QN_HULLS*C_W-1:0] slot_c_s2;
  wire    [  QN_HULLS*D_W-1:0] slot_d_s2;
  wire    [      QN_HULLS-1:0] slot_double_s2;
  wire    [      QN_HULLS-1:0] slot_drop_last_s2;
  wire    [      QN_HULLS-1:0] slot_row_term_s2;
  wire                         field_bad_s2;
  wire                         align_bad_s2;
  wire                         master_target_s2;

  // stage 3: first products
  reg                          valid_s3;
  reg     [      QN_CMD_W-1:0] cmd_s3;
  reg     [ QN_RING_IDX_W-1:0] index_s3;
  reg                          marker_s3;
  reg                          decerr_s3;
  reg     [       CLASS_W-1:0] class_s3;
  reg     [      QN_HULLS-1:0] slot_valid_s3;
  reg     [    QN_HULLS_W-1:0] slot_base_s3;
  reg     [  QN_HULLS*A_W-1:0] slot_a_s3;
  reg     [  QN_HULLS*B_W-1:0] slot_b_s3;
  reg     [  QN_HULLS*C_W-1:0] slot_c_s3;
  reg     [  QN_HULLS*D_W-1:0] slot_d_s3;
  reg     [      QN_HULLS-1:0] slot_double_s3;
  reg     [      QN_HULLS-1:0] slot_drop_last_s3;
  reg     [      QN_HULLS-1:0] slot_row_term_s3;
  reg                          opcode_bad_s3;
  reg                          kernel_bad_s3;
  reg                          align_bad_s3;
  reg                          field_bad_s3;
  reg                          master_load_s3;

  // stage 4: full products
  reg                          valid_s4;
  reg     [      QN_CMD_W-1:0] cmd_s4;
  reg     [ QN_RING_IDX_W-1:0] index_s4;
  reg                          marker_s4;
  reg                          decerr_s4;
  reg     [       CLASS_W-1:0] class_s4;
  reg     [            AW-1:0] base_s4             [0:QN_HULLS-1];
  reg     [      QN_HULLS-1:0] hull_s4;
  reg     [      QN_HULLS-1:0] double_s4;
  reg     [      QN_HULLS-1:0] drop_last_s4;
  reg     [      QN_HULLS-1:0] row_term_s4;
  reg     [          AB_W-1:0] ab_s4               [0:QN_HULLS-1];
  reg     [          CD_W-1:0] cd_s4               [0:QN_HULLS-1];
  reg     [    ROW_TERM_W-1:0] row_span_s4;
  reg     [ MEM_PRODUCT_W-1:0] mem_plane_s4;
  reg     [ MEM_PRODUCT_W-1:0] mem_row_s4;
  reg     [    MEM_WORD_W-1:0] mem_word_s4;
  reg                          opcode_bad_s4;
  reg                          kernel_bad_s4;
  reg                          align_bad_s4;
  reg                          field_bad_s4;
  reg                          master_load_s4;

  // stage 5: last words
  reg                          valid_s5;
  reg     [      QN_CMD_W-1:0] cmd_s5;
  reg     [ QN_RING_IDX_W-1:0] index_s5;
  reg                          marker_s5;
  reg                          decerr_s5;
  reg     [       CLASS_W-1:0] class_s5;
  reg     [            AW-1:0] base_s5             [0:QN_HULLS-1];
  reg     [      QN_HULLS-1:0] hull_s5;
  reg     [      QN_HULLS-1:0] drop_last_s5;
  reg     [      QN_HULLS-1:0] row_term_s5;
  reg     [      QN_HULLS-1:0] overflow_s5;
  reg     [        SIZE_W-1:0] size_s5             [0:QN_HULLS-1];
  reg     [    ROW_TERM_W-1:0] row_span_s5;
  reg     [     MEM_SUM_W-1:0] mem_sum_s5;
  reg                          opcode_bad_s5;
  reg                          kernel_bad_s5;
  reg                          align_bad_s5;
  reg                          field_bad_s5;
  reg                          master_load_s5;

  // stage 6: region checks
  reg                          valid_s6;
  reg     [      QN_CMD_W-1:0] cmd_s6;
  reg     [ QN_RING_IDX_W-1:0] index_s6;
  reg                          marker_s6;
  reg                          decerr_s6;
  reg     [       CLASS_W-1:0] class_s6;
  reg     [            AW-1:0] base_s6             [0:QN_HULLS-1];
  reg     [      QN_HULLS-1:0] hull_s6;
  reg     [      QN_HULLS-1:0] overflow_s6;
  reg     [        LAST_W-1:0] last_s6             [0:QN_HULLS-1];
  reg                          mem_bad_s6;
  reg                          opcode_bad_s6;
  reg                          kernel_bad_s6;
  reg                          align_bad_s6;
  reg                          field_bad_s6;
  reg                          master_load_s6;

  reg     [      QN_HULLS-1:0] spad_bad_s6;
  wire    [        LAST_W-1:0] limit_s6;
  wire    [     QN_UNIT_W-1:0] unit_s6;
  wire    [    QN_CAUSE_W-1:0] cause_s6;

  // stage 7: decoder output register
  reg                          valid_s7;

  integer                      j;
  integer                      k;

  // output size minus one, from the input size minus one, both pads and the kernel size minus one
  function [MAP_DIFF_W-1:0] map_difference;
    input [QN_F_CONV_H_W-1:0] size_m1;
    input [QN_F_ARR_PAD_W-1:0] pad_first;
    input [QN_F_ARR_PAD_W-1:0] pad_second;
    input [QN_F_CONV_K_W-1:0] kernel_m1;
    begin
      map_difference = {{(MAP_DIFF_W - QN_F_CONV_H_W) {1'b0}}, size_m1} +
          {{(MAP_DIFF_W - QN_F_ARR_PAD_W) {1'b0}}, pad_first} +
          {{(MAP_DIFF_W - QN_F_ARR_PAD_W) {1'b0}}, pad_second} -
          {{(MAP_DIFF_W - QN_F_CONV_K_W) {1'b0}}, kernel_m1};
    end
  endfunction

  assign advance = !(decode_valid && !decode_take);
  assign queue_pop = advance && !flush;
  assign decode_valid = valid_s7;

  // oldest command still in decode or the queue
  assign front_valid = valid_s7 || valid_s6 || valid_s5 || valid_s4 || valid_s3 || valid_s2 ||
      valid_s1 || queue_valid;
  assign front_index = valid_s7 ? decode_index : valid_s6 ? index_s6 : valid_s5 ? index_s5 :
      valid_s4 ? index_s4 : valid_s3 ? index_s3 : valid_s2 ? index_s2 : valid_s1 ? index_s1 :
      queue_data[QN_CMDQ_INDEX_LSB+:QN_RING_IDX_W];

  // stage 1: classes and output map size
  assign op_s1 = cmd_s1[QN_F_OP_LSB+:QN_F_OP_W];
  assign pad_s1 = cmd_s1[QN_F_ARR_PAD_LSB+:QN_F_ARR_PAD_W];
  assign pad_top_s1 = cmd_s1[QN_F_ARR_EDGE_LSB+QN_EDGE_TOP] ? pad_s1 : {QN_F_ARR_PAD_W{1'b0}};
  assign pad_bottom_s1 = cmd_s1[QN_F_ARR_EDGE_LSB+QN_EDGE_BOTTOM] ? pad_s1 : {QN_F_ARR_PAD_W{1'b0}};
  assign pad_left_s1 = cmd_s1[QN_F_ARR_EDGE_LSB+QN_EDGE_LEFT] ? pad_s1 : {QN_F_ARR_PAD_W{1'b0}};
  assign pad_right_s1 = cmd_s1[QN_F_ARR_EDGE_LSB+QN_EDGE_RIGHT] ? pad_s1 : {QN_F_ARR_PAD_W{1'b0}};
  assign out_rows_m1_s1 = map_difference(
      cmd_s1[QN_F_CONV_H_LSB+:QN_F_CONV_H_W],
      pad_top_s1,
      pad_bottom_s1,
      cmd_s1[QN_F_CONV_K_LSB+:QN_F_CONV_K_W]
  );
  assign out_cols_m1_s1 = map_difference(
      cmd_s1[QN_F_CONV_W_LSB+:QN_F_CONV_W_W],
      pad_left_s1,
      pad_right_s1,
      cmd_s1[QN_F_CONV_K_LSB+:QN_F_CONV_K_W]
  );

  always @* begin
    class_s1 = {CLASS_W{1'b0}};
    case (op_s1)
      QN_OP_NOP: class_s1[CLASS_NOP] = 1'b1;
      QN_OP_LOAD: class_s1[CLASS_LOAD] = 1'b1;
      QN_OP_LOAD_CVT: class_s1[CLASS_LOAD] = 1'b1;
      QN_OP_STORE, QN_OP_STORE_CVT: class_s1[CLASS_DMA] = 1'b1;
      QN_OP_CONV_FWD, QN_OP_CONV_BWD, QN_OP_CONV_WGRAD: class_s1[CLASS_CONV] = 1'b1;
      QN_OP_FC_FWD, QN_OP_FC_BWD, QN_OP_OUTER: class_s1[CLASS_FC] = 1'b1;
      QN_OP_MAXPOOL, QN_OP_MAXPOOL_BWD, QN_OP_AVGPOOL, QN_OP_AVGPOOL_BWD: begin
        class_s1[CLASS_VEC]  = 1'b1;
        class_s1[CLASS_POOL] = 1'b1;
      end
      QN_OP_BIAS_ADD, QN_OP_BIAS_GRAD, QN_OP_RELU, QN_OP_RELU_BWD, QN_OP_SIGMOID,
          QN_OP_SIGMOID_BWD, QN_OP_MSE_GRAD, QN_OP_SCALE, QN_OP_CVT, QN_OP_ADD:
      class_s1[CLASS_VEC] = 1'b1;
      QN_OP_STEP_BEGIN: class_s1[CLASS_STEP] = 1'b1;
      QN_OP_COMMIT: class_s1[CLASS_COMMIT] = 1'b1;
      default: ;
    endcase
    if (class_s1[CLASS_LOAD]) class_s1[CLASS_DMA] = 1'b1;
    if ((op_s1 == QN_OP_LOAD_CVT) || (op_s1 == QN_OP_STORE_CVT)) class_s1[CLASS_CVT] = 1'b1;
    class_s1[CLASS_KNOWN] = |class_s1;
  end

  // stage 2: operand shapes and static field checks
  qn_cmd_shape u_shape (
      .cmd             (cmd_s2),
      .is_dma          (class_s2[CLASS_DMA]),
      .is_load         (class_s2[CLASS_LOAD]),
      .is_cvt          (class_s2[CLASS_CVT]),
      .is_conv         (class_s2[CLASS_CONV]),
      .is_fc           (class_s2[CLASS_FC]),
      .is_vec          (class_s2[CLASS_VEC]),
      .is_pool         (class_s2[CLASS_POOL]),
      .is_commit       (class_s2[CLASS_COMMIT]),
      .out_rows_m1     (out_rows_m1_s2),
      .out_cols_m1_div8(out_cols_m1_div8_s2),
      .kernel_bad      (kernel_bad_s2),
      .map_big         (map_big_s2),
      .slot_valid      (slot_valid_s2),
      .slot_base       (slot_base_s2),
      .slot_a          (slot_a_s2),
      .slot_b          (slot_b_s2),
      .slot_c          (slot_c_s2),
      .slot_d          (slot_d_s2),
      .slot_double     (slot_double_s2),
      .slot_drop_last  (slot_drop_last_s2),
      .slot_row_term   (slot_row_term_s2),
      .field_bad       (field_bad_s2),
      .align_bad       (align_bad_s2),
      .master_target   (master_target_s2)
  );

  // stage 3: partial products
  wire [AB_W-1:0] ab_s3[0:QN_HULLS-1];
  wire [CD_W-1:0] cd_s3[0:QN_HULLS-1];

  genvar g;
  generate
    for (g = 0; g < QN_HULLS; g = g + 1) begin : g_mul
      assign ab_s3[g] = slot_a_s3[g*A_W+:A_W] * slot_b_s3[g*B_W+:B_W];
      assign cd_s3[g] = slot_c_s3[g*C_W+:C_W] * slot_d_s3[g*D_W+:D_W];
    end
  endgenerate

  wire [QN_F_DMA_LEN1_W-1:0] dma_rows_m1_s3 = cmd_s3[QN_F_DMA_LEN1_LSB+:QN_F_DMA_LEN1_W];
  wire [QN_F_DMA_LEN2_W-1:0] dma_planes_m1_s3 = cmd_s3[QN_F_DMA_LEN2_LSB+:QN_F_DMA_LEN2_W];
  wire [QN_F_DMA_LEN0_W-1:0] dma_words_m1_s3 = cmd_s3[QN_F_DMA_LEN0_LSB+:QN_F_DMA_LEN0_W];
  wire [QN_F_DMA_SSTR1_W-1:0] spad_row_stride_s3 = cmd_s3[QN_F_DMA_SSTR1_LSB+:QN_F_DMA_SSTR1_W];
  wire [QN_F_DMA_MSTR1_W-1:0] mem_row_stride_s3 = cmd_s3[QN_F_DMA_MSTR1_LSB+:QN_F_DMA_MSTR1_W];
  wire [QN_F_DMA_MSTR2_W-1:0] mem_plane_stride_s3 = cmd_s3[QN_F_DMA_MSTR2_LSB+:QN_F_DMA_MSTR2_W];
  wire [ROW_PRODUCT_W-1:0] spad_row_product_s3 = dma_rows_m1_s3 * spad_row_stride_s3;
  wire [ROW_TERM_W-1:0] row_span_s3 = {1'b0, spad_row_product_s3} +
      {{(ROW_TERM_W - QN_F_DMA_LEN0_W) {1'b0}}, dma_words_m1_s3} +
      {{(ROW_TERM_W - 1) {1'b0}}, 1'b1};

  // stage 4: full products, saturated to the scratchpad range
  wire [PRODUCT_W-1:0] product_s4[0:QN_HULLS-1];
  wire [SIZE_W-1:0] size_s4[0:QN_HULLS-1];
  wire [QN_HULLS-1:0] overflow_s4;

  generate
    for (g = 0; g < QN_HULLS; g = g + 1) begin : g_prod
      assign product_s4[g] = ab_s4[g] * cd_s4[g];
      assign overflow_s4[g] = |product_s4[g][PRODUCT_W-1:SATURATE_W];
      assign size_s4[g] = double_s4[g] ? {product_s4[g][SATURATE_W-1:0], 1'b0} :
          {1'b0, product_s4[g][SATURATE_W-1:0]};
    end
  endgenerate

  wire [MEM_SUM_W-1:0] mem_sum_s4 = {1'b0, mem_plane_s4} + {1'b0, mem_row_s4} +
      {{(MEM_SUM_W - MEM_WORD_W) {1'b0}}, mem_word_s4};

  // stage 5: last word of every slot, end of the memory range
  wire [LAST_W-1:0] last_s5[0:QN_HULLS-1];
  wire [MEM_W:0] mem_end_s5 = {1'b0, cmd_s5[QN_F_DMA_MEM_LSB+:MEM_W]} +
      {{(MEM_W + 1 - MEM_SUM_W) {1'b0}}, mem_sum_s5};

  generate
    for (g = 0; g < QN_HULLS; g = g + 1) begin : g_last
      assign last_s5[g] = {{(LAST_W - AW) {1'b0}}, base_s5[g]} +
          {{(LAST_W - SIZE_W) {1'b0}}, size_s5[g]} +
          (row_term_s5[g] ? {{(LAST_W - ROW_TERM_W) {1'b0}}, row_span_s5} : {LAST_W{1'b0}}) -
          {{(LAST_W - 2) {1'b0}}, drop_last_s5[g], !drop_last_s5[g]};
    end
  endgenerate

  // stage 6: regions and cause
  assign limit_s6 = (class_s6[CLASS_DMA] && (base_s6[QN_HULL_IN_A] >= MASTER_FIRST ||
      base_s6[QN_HULL_OUT_C] >= MASTER_FIRST)) ? MASTER_LIMIT : DATA_LIMIT;

  always @* begin
    for (j = 0; j < QN_HULLS; j = j + 1)
    spad_bad_s6[j] = hull_s6[j] && (overflow_s6[j] || (last_s6[j] > limit_s6));
  end

  assign unit_s6 = class_s6[CLASS_DMA] ? QN_UNIT_DMA : class_s6[CLASS_CONV] ||
      class_s6[CLASS_FC] ? QN_UNIT_ARR : class_s6[CLASS_VEC] ? QN_UNIT_VEC : QN_UNIT_UPD;
  assign cause_s6 = opcode_bad_s6 ? QN_CAUSE_OPCODE : (|spad_bad_s6) ? QN_CAUSE_SPAD_EXTENT :
      mem_bad_s6 ? QN_CAUSE_MEM_EXTENT : kernel_bad_s6 ? QN_CAUSE_KERNEL :
      align_bad_s6 ? QN_CAUSE_ALIGN : field_bad_s6 ? QN_CAUSE_FIELD : QN_CAUSE_NONE;

  // valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else if (flush) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= queue_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  // datapath
  always @(posedge clk) begin
    if (advance) begin
      cmd_s1 <= queue_data[QN_CMDQ_CMD_LSB+:QN_CMD_W];
      index_s1 <= queue_data[QN_CMDQ_INDEX_LSB+:QN_RING_IDX_W];
      marker_s1 <= queue_data[QN_CMDQ_MARKER];
      decerr_s1 <= queue_data[QN_CMDQ_DECERR];

      cmd_s2 <= cmd_s1;
      index_s2 <= index_s1;
      marker_s2 <= marker_s1;
      decerr_s2 <= decerr_s1;
      class_s2 <= class_s1;
      out_rows_m1_s2 <= out_rows_m1_s1[MAP_SIGN] ? {OUT_ROWS_W{1'b0}} :
          out_rows_m1_s1[OUT_ROWS_W-1:0];
      out_cols_m1_div8_s2 <= out_cols_m1_s1[MAP_SIGN] ? {OUT_COLS8_W{1'b0}} :
          out_cols_m1_s1[QN_F_CONV_W_W:QN_FP32_LANES_LOG2];
      kernel_bad_s2 <= class_s1[CLASS_CONV] &&
          (out_rows_m1_s1[MAP_SIGN] || out_cols_m1_s1[MAP_SIGN]);
      map_big_s2 <= (!out_rows_m1_s1[MAP_SIGN] && (out_rows_m1_s1[MAP_SIGN-1:0] > ROWS_LAST)) ||
          (!out_cols_m1_s1[MAP_SIGN] && (out_cols_m1_s1[MAP_SIGN-1:0] > COLS_LAST));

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
      slot_double_s3 <= slot_double_s2;
      slot_drop_last_s3 <= slot_drop_last_s2;
      slot_row_term_s3 <= slot_row_term_s2;
      opcode_bad_s3 <= !class_s2[CLASS_KNOWN];
      kernel_bad_s3 <= kernel_bad_s2;
      align_bad_s3 <= align_bad_s2;
      field_bad_s3 <= field_bad_s2;
      master_load_s3 <= class_s2[CLASS_LOAD] && master_target_s2;

      cmd_s4 <= cmd_s3;
      index_s4 <= index_s3;
      marker_s4 <= marker_s3;
      decerr_s4 <= decerr_s3;
      class_s4 <= class_s3;
      for (k = 0; k < QN_HULLS; k = k + 1) begin
        base_s4[k] <= slot_base_s3[k*AW+:AW];
        ab_s4[k]   <= ab_s3[k];
        cd_s4[k]   <= cd_s3[k];
      end
      hull_s4 <= slot_valid_s3;
      double_s4 <= slot_double_s3;
      drop_last_s4 <= slot_drop_last_s3;
      row_term_s4 <= slot_row_term_s3;
      row_span_s4 <= row_span_s3;
      mem_plane_s4 <= dma_planes_m1_s3 * mem_plane_stride_s3;
      mem_row_s4 <= dma_rows_m1_s3 * mem_row_stride_s3;
      mem_word_s4 <= class_s3[CLASS_CVT] ? {dma_words_m1_s3, 1'b1} : {1'b0, dma_words_m1_s3};
      opcode_bad_s4 <= opcode_bad_s3;
      kernel_bad_s4 <= kernel_bad_s3;
      align_bad_s4 <= align_bad_s3;
      field_bad_s4 <= field_bad_s3;
      master_load_s4 <= master_load_s3;

      cmd_s5 <= cmd_s4;
      index_s5 <= index_s4;
      marker_s5 <= marker_s4;
      decerr_s5 <= decerr_s4;
      class_s5 <= class_s4;
      for (k = 0; k < QN_HULLS; k = k + 1) begin
        base_s5[k] <= base_s4[k];
        size_s5[k] <= size_s4[k];
      end
      hull_s5 <= hull_s4;
      drop_last_s5 <= drop_last_s4;
      row_term_s5 <= row_term_s4;
      overflow_s5 <= overflow_s4 & hull_s4;
      row_span_s5 <= row_span_s4;
      mem_sum_s5 <= mem_sum_s4;
      opcode_bad_s5 <= opcode_bad_s4;
      kernel_bad_s5 <= kernel_bad_s4;
      align_bad_s5 <= align_bad_s4;
      field_bad_s5 <= field_bad_s4;
      master_load_s5 <= master_load_s4;

      cmd_s6 <= cmd_s5;
      index_s6 <= index_s5;
      marker_s6 <= marker_s5;
      decerr_s6 <= decerr_s5;
      class_s6 <= class_s5;
      for (k = 0; k < QN_HULLS; k = k + 1) begin
        base_s6[k] <= base_s5[k];
        last_s6[k] <= last_s5[k];
      end
      hull_s6 <= hull_s5;
      overflow_s6 <= overflow_s5;
      mem_bad_s6 <= class_s5[CLASS_DMA] && mem_end_s5[MEM_W];
      opcode_bad_s6 <= opcode_bad_s5;
      kernel_bad_s6 <= kernel_bad_s5;
      align_bad_s6 <= align_bad_s5;
      field_bad_s6 <= field_bad_s5;
      master_load_s6 <= master_load_s5;

      decode_cmd <= cmd_s6;
      decode_index <= index_s6;
      decode_marker <= marker_s6;
      decode_decerr <= decerr_s6;
      decode_unit <= unit_s6;
      decode_nop <= class_s6[CLASS_NOP];
      decode_step <= class_s6[CLASS_STEP];
      decode_commit <= class_s6[CLASS_COMMIT];
      decode_master_load <= master_load_s6;
      decode_cause <= cause_s6;
      decode_hull_valid <= hull_s6;
      for (k = 0; k < QN_HULLS; k = k + 1) begin
        decode_hull_lo[k*AW+:AW] <= base_s6[k];
        decode_hull_hi[k*AW+:AW] <= last_s6[k][AW-1:0];
      end
    end
  end

endmodule
