// The vector sequencer walks each vector command over its map one group at a time, a group being
// up to 16 elements of one row. The words a group reads (A, and B where the operation has one)
// form one stream that alternates between the two read ports, so every cycle issues and later
// collects a chunk of at most two words, one per port. Collected groups are widened to FP32 and
// handed to qn_vec with the output address and the reduction bookkeeping of the group. Pooling
// forward walks the pooled rows and reads both window rows of A per group. Pooling backward
// walks the full-size output and reads each pooled word once per row pair, expanding it to the
// window while widening.
module qn_vseq (
    clk,
    rst_n,
    cmd_vseq_valid,
    vseq_cmd_ready,
    cmd_vseq_cmd,
    cmd_vseq_tag,
    vseq_spad_rd_req,
    vseq_spad_rd_addr,
    spad_vseq_rd_gnt,
    spad_vseq_rd_valid,
    spad_vseq_rd_data,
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
    vseq_vec_cmd_last
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  `include "qn_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AW = QN_SPAD_AW;
  localparam integer WW = QN_WORD_W;
  localparam integer GROUP = 16;
  localparam integer HALF = 8;
  localparam integer BF16_W = 16;
  localparam integer FP32_W = 32;
  localparam integer MASK_W = 2;
  localparam integer GROUP_LSB = $clog2(GROUP);
  localparam integer FP32_WORD_LSB = $clog2(HALF);
  localparam integer GROUP_INDEX_W = QN_F_VEC_W_W - GROUP_LSB;
  localparam integer CHANNEL_W = QN_F_VEC_CH_W;
  localparam [FP32_W-1:0] FP32_ONE = 32'h3F80_0000;

  // word roles inside a group
  localparam [1:0] ROLE_A_LO = 2'd0;
  localparam [1:0] ROLE_A_HI = 2'd1;
  localparam [1:0] ROLE_B_LO = 2'd2;
  localparam [1:0] ROLE_B_HI = 2'd3;

  // descriptor layout
  localparam integer DESC_OP = 0;
  localparam integer DESC_TAG = DESC_OP + 8;
  localparam integer DESC_IMM = DESC_TAG + 3;
  localparam integer DESC_A_FP32 = DESC_IMM + 32;
  localparam integer DESC_B_FP32 = DESC_A_FP32 + 1;
  localparam integer DESC_BIAS = DESC_B_FP32 + 1;
  localparam integer DESC_A_HI = DESC_BIAS + 1;
  localparam integer DESC_B_LO = DESC_A_HI + 1;
  localparam integer DESC_B_HI = DESC_B_LO + 1;
  localparam integer DESC_PARITY = DESC_B_HI + 1;
  localparam integer DESC_ACT = DESC_PARITY + 1;
  localparam integer DESC_C_ADDR = DESC_ACT + 16;
  localparam integer DESC_C_FP32 = DESC_C_ADDR + AW;
  localparam integer DESC_C_LANE = DESC_C_FP32 + 1;
  localparam integer DESC_B_LANE = DESC_C_LANE + 4;
  localparam integer DESC_SUM_BASE = DESC_B_LANE + 4;
  localparam integer DESC_FIRST = DESC_SUM_BASE + 2;
  localparam integer DESC_LAST = DESC_FIRST + 1;
  localparam integer DESC_CMD_LAST = DESC_LAST + 1;
  localparam integer DESC_UPPER = DESC_CMD_LAST + 1;
  localparam integer DESC_ODD = DESC_UPPER + 1;
  localparam integer DESC_W = DESC_ODD + 1;
  localparam integer DESC_DEPTH = 8;
  localparam integer PORTS = 2;
  localparam integer C_LANE_W = $clog2(QN_BF16_LANES);
  localparam integer SUM_BASE_W = 2;

  input wire clk;
  input wire rst_n;
  input wire cmd_vseq_valid;
  output wire vseq_cmd_ready;
  input wire [QN_CMD_W-1:0] cmd_vseq_cmd;
  input wire [QN_TAG_W-1:0] cmd_vseq_tag;
  output wire [PORTS-1:0] vseq_spad_rd_req;
  output wire [PORTS*AW-1:0] vseq_spad_rd_addr;
  input wire [PORTS-1:0] spad_vseq_rd_gnt;
  input wire [PORTS-1:0] spad_vseq_rd_valid;
  input wire [PORTS*WW-1:0] spad_vseq_rd_data;
  output reg vseq_vec_valid;
  input wire vec_vseq_ready;
  output reg [QN_F_OP_W-1:0] vseq_vec_op;
  output reg [QN_TAG_W-1:0] vseq_vec_tag;
  output reg [FP32_W-1:0] vseq_vec_imm;
  output reg [2*WW-1:0] vseq_vec_a;
  output reg [2*WW-1:0] vseq_vec_b;
  output reg [QN_BF16_LANES-1:0] vseq_vec_act;
  output reg [AW-1:0] vseq_vec_c_addr;
  output reg vseq_vec_c_fp32;
  output reg [C_LANE_W-1:0] vseq_vec_c_lane;
  output reg [SUM_BASE_W-1:0] vseq_vec_sum_base;
  output reg vseq_vec_group_first;
  output reg vseq_vec_group_last;
  output reg vseq_vec_cmd_last;

  // Command fields
  wire [7:0] cmd_op = cmd_vseq_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  wire cmd_fire = cmd_vseq_valid && vseq_cmd_ready;
  wire cmd_pool_fwd = (cmd_op == QN_OP_MAXPOOL) || (cmd_op == QN_OP_AVGPOOL);
  wire cmd_pool_bwd = (cmd_op == QN_OP_MAXPOOL_BWD) || (cmd_op == QN_OP_AVGPOOL_BWD);
  wire cmd_a_fp32 = cmd_vseq_cmd[QN_F_VEC_A_FP32];
  wire [QN_F_VEC_H_W-1:0] cmd_rows = cmd_vseq_cmd[QN_F_VEC_H_LSB+:QN_F_VEC_H_W];
  wire [QN_F_VEC_W_W-1:0] cmd_cols = cmd_vseq_cmd[QN_F_VEC_W_LSB+:QN_F_VEC_W_W];
  wire [AW-1:0] cmd_fp32_words_m1 =
      {{(AW - QN_F_VEC_W_W + FP32_WORD_LSB) {1'b0}}, cmd_cols[QN_F_VEC_W_W-1:FP32_WORD_LSB]};
  wire [AW-1:0] cmd_bf16_words_m1 =
      {{(AW - GROUP_INDEX_W) {1'b0}}, cmd_cols[QN_F_VEC_W_W-1:GROUP_LSB]};
  wire [AW-1:0] cmd_row_words = (cmd_a_fp32 ? cmd_fp32_words_m1 : cmd_bf16_words_m1) + 1'b1;

  reg walk_busy;
  reg [7:0] walk_op;
  reg [2:0] walk_tag;
  reg [31:0] walk_imm;
  reg walk_a_fp32;
  reg walk_b_fp32;
  reg walk_c_fp32;
  reg walk_uses_b;
  reg walk_bias;
  reg walk_bias_grad;
  reg walk_pool_fwd;
  reg walk_pool_bwd;
  reg [AW-1:0] walk_row_words;
  reg [AW-1:0] walk_b_base;
  reg [AW-1:0] walk_c_base;
  reg [QN_F_VEC_CH_W-1:0] walk_ch_last;
  reg [QN_F_VEC_H_W-1:0] walk_row_last;
  reg [QN_F_VEC_W_W-1:0] walk_col_last;

  reg [AW-1:0] a_ptr;
  reg [AW-1:0] b_ptr;
  reg [AW-1:0] c_ptr;
  reg [AW-1:0] a_row_ptr;
  reg [AW-1:0] b_row_ptr;
  reg [QN_F_VEC_CH_W-1:0] channel;
  reg [QN_F_VEC_H_W-1:0] row;
  reg [GROUP_INDEX_W-1:0] group;
  reg chunk;
  reg [1:0] channel_words;
  reg port_parity;

  assign vseq_cmd_ready = !walk_busy;

  // Group shape
  wire row_end = (group == walk_col_last[QN_F_VEC_W_W-1:GROUP_LSB]);
  wire wide = !row_end || walk_col_last[FP32_WORD_LSB];
  reg [GROUP-1:0] group_act;
  integer element;
  always @(*) begin
    for (element = 0; element < GROUP; element = element + 1)
    group_act[element] = !row_end ||
        (element[GROUP_LSB-1:0] <= walk_col_last[GROUP_LSB-1:0]);
  end

  wire group_first = (row == {QN_F_VEC_H_W{1'b0}}) && (group == {GROUP_INDEX_W{1'b0}});
  wire group_last = (row == walk_row_last) && row_end;
  wire cmd_end = group_last && (channel == walk_ch_last);

  // Words of the group
  wire has_a_hi = walk_a_fp32 && wide && !walk_pool_bwd;
  wire has_b_lo = walk_uses_b;
  wire has_b_hi = walk_uses_b && !walk_bias && !walk_pool_bwd && walk_b_fp32 && wide;
  wire [2:0] group_words = 3'd1 + {2'd0, has_a_hi} + {2'd0, has_b_lo} + {2'd0, has_b_hi};

  // A word of 16 pooled lanes serves two groups.
  wire pair_step = group[0] || row_end;
  wire [1:0] a_step = walk_pool_bwd ? {1'b0, walk_a_fp32 || pair_step} : (has_a_hi ? 2'd2 : 2'd1);
  wire [1:0] b_step = (walk_pool_fwd || walk_pool_bwd) ? {1'b0, pair_step} :
      ((walk_b_fp32 && wide) ? 2'd2 : 2'd1);
  wire [1:0] c_step = walk_pool_fwd ? {1'b0, walk_c_fp32 || pair_step} :
      ((walk_c_fp32 && wide) ? 2'd2 : 2'd1);
  wire [AW-1:0] a_next = a_ptr + {{(AW - 2) {1'b0}}, a_step};
  wire [AW-1:0] b_next = b_ptr + {{(AW - 2) {1'b0}}, b_step};

  // word of a channel in a vector of CH values
  wire [AW-1:0] channel_fp32_word =
      {{(AW - CHANNEL_W + FP32_WORD_LSB) {1'b0}}, channel[CHANNEL_W-1:FP32_WORD_LSB]};
  wire [AW-1:0] channel_bf16_word =
      {{(AW - CHANNEL_W + GROUP_LSB) {1'b0}}, channel[CHANNEL_W-1:GROUP_LSB]};
  wire [AW-1:0] bias_addr = walk_b_base + (walk_b_fp32 ? channel_fp32_word : channel_bf16_word);
  wire [AW-1:0] b_lo_addr = walk_bias ? bias_addr :
      (walk_pool_fwd ? a_ptr + walk_row_words : b_ptr);
  wire [AW-1:0] b_hi_addr = b_lo_addr + 1'b1;
  wire [AW-1:0] c_vec_addr = walk_c_base + (walk_c_fp32 ? channel_fp32_word : channel_bf16_word);

  // Chunk of the walk
  wire [AW-1:0] first_addr = !chunk ? a_ptr : (has_a_hi ? b_lo_addr : b_hi_addr);
  wire [AW-1:0] second_addr = chunk ? b_hi_addr : (has_a_hi ? a_ptr + 1'b1 : b_lo_addr);
  wire has_second = chunk ? (group_words == 3'd4) : (group_words >= 3'd2);
  wire chunk_final = chunk || (group_words <= 3'd2);

  wire [1:0] port_push_ready;
  wire desc_push_ready;
  wire walk_emit = walk_busy && (&port_push_ready) && (chunk || desc_push_ready);
  wire group_done = walk_emit && chunk_final;

  wire [1:0] port_push_valid;
  wire [AW-1:0] port_push_addr[0:1];
  assign port_push_valid[0] = walk_emit && (!port_parity || has_second);
  assign port_push_valid[1] = walk_emit && (port_parity || has_second);
  assign port_push_addr[0]  = port_parity ? second_addr : first_addr;
  assign port_push_addr[1]  = port_parity ? first_addr : second_addr;

  wire [DESC_W-1:0] desc_in;
  assign desc_in[DESC_OP+:8] = walk_op;
  assign desc_in[DESC_TAG+:3] = walk_tag;
  // Pooling forward has no immediate, so imm carries the mask word address, c_lane[3] the upper
  // half of the output word and group_last the group that completes the word.
  assign desc_in[DESC_IMM+:32] = walk_pool_fwd ? {{(32 - AW) {1'b0}}, b_ptr} : walk_imm;
  assign desc_in[DESC_A_FP32] = walk_a_fp32;
  assign desc_in[DESC_B_FP32] = walk_b_fp32;
  assign desc_in[DESC_BIAS] = walk_bias;
  assign desc_in[DESC_A_HI] = has_a_hi;
  assign desc_in[DESC_B_LO] = has_b_lo;
  assign desc_in[DESC_B_HI] = has_b_hi;
  assign desc_in[DESC_PARITY] = port_parity;
  assign desc_in[DESC_ACT+:16] = group_act;
  assign desc_in[DESC_C_ADDR+:AW] = walk_bias_grad ? c_vec_addr : c_ptr;
  assign desc_in[DESC_C_FP32] = walk_c_fp32;
  assign desc_in[DESC_C_LANE+:4] = walk_pool_fwd ? {group[0], 3'd0} :
      (walk_c_fp32 ? {1'b0, channel[2:0]} : channel[3:0]);
  assign desc_in[DESC_B_LANE+:4] = walk_b_fp32 ? {1'b0, channel[2:0]} : channel[3:0];
  assign desc_in[DESC_SUM_BASE+:2] = walk_a_fp32 ? channel_words : {channel_words[0], 1'b0};
  assign desc_in[DESC_FIRST] = group_first;
  assign desc_in[DESC_LAST] = walk_pool_fwd ? pair_step : group_last;
  assign desc_in[DESC_CMD_LAST] = cmd_end;
  assign desc_in[DESC_UPPER] = group[0];
  assign desc_in[DESC_ODD] = row[0];

  // Walk state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy <= 1'b0;
      walk_op <= 8'd0;
      walk_tag <= 3'd0;
      walk_imm <= 32'd0;
      walk_a_fp32 <= 1'b0;
      walk_b_fp32 <= 1'b0;
      walk_c_fp32 <= 1'b0;
      walk_uses_b <= 1'b0;
      walk_bias <= 1'b0;
      walk_bias_grad <= 1'b0;
      walk_pool_fwd <= 1'b0;
      walk_pool_bwd <= 1'b0;
      walk_row_words <= {AW{1'b0}};
      walk_b_base <= {AW{1'b0}};
      walk_c_base <= {AW{1'b0}};
      walk_ch_last <= {QN_F_VEC_CH_W{1'b0}};
      walk_row_last <= {QN_F_VEC_H_W{1'b0}};
      walk_col_last <= {QN_F_VEC_W_W{1'b0}};
      a_ptr <= {AW{1'b0}};
      b_ptr <= {AW{1'b0}};
      c_ptr <= {AW{1'b0}};
      a_row_ptr <= {AW{1'b0}};
      b_row_ptr <= {AW{1'b0}};
      channel <= {QN_F_VEC_CH_W{1'b0}};
      row <= {QN_F_VEC_H_W{1'b0}};
      group <= {GROUP_INDEX_W{1'b0}};
      chunk <= 1'b0;
      channel_words <= 2'd0;
      port_parity <= 1'b0;
    end else if (cmd_fire) begin
      walk_busy <= 1'b1;
      walk_op <= cmd_op;
      walk_tag <= cmd_vseq_tag;
      walk_imm <= cmd_vseq_cmd[QN_F_VEC_IMM_LSB+:QN_F_VEC_IMM_W];
      walk_a_fp32 <= cmd_vseq_cmd[QN_F_VEC_A_FP32];
      walk_b_fp32 <= cmd_pool_fwd ? cmd_a_fp32 : cmd_vseq_cmd[QN_F_VEC_B_FP32];
      walk_c_fp32 <= cmd_vseq_cmd[QN_F_VEC_C_FP32];
      walk_uses_b <= (cmd_op == QN_OP_BIAS_ADD) || (cmd_op == QN_OP_BIAS_GRAD) ||
          (cmd_op == QN_OP_RELU_BWD) || (cmd_op == QN_OP_MSE_GRAD) || (cmd_op == QN_OP_ADD) ||
          (cmd_op == QN_OP_SIGMOID_BWD) || (cmd_op == QN_OP_MAXPOOL_BWD) || cmd_pool_fwd;
      walk_bias <= (cmd_op == QN_OP_BIAS_ADD) || (cmd_op == QN_OP_BIAS_GRAD);
      walk_bias_grad <= (cmd_op == QN_OP_BIAS_GRAD);
      walk_pool_fwd <= cmd_pool_fwd;
      walk_pool_bwd <= cmd_pool_bwd;
      walk_row_words <= cmd_row_words;
      walk_b_base <= cmd_vseq_cmd[QN_F_VEC_B_LSB+:AW];
      walk_c_base <= cmd_vseq_cmd[QN_F_VEC_C_LSB+:AW];
      walk_ch_last <= cmd_vseq_cmd[QN_F_VEC_CH_LSB+:QN_F_VEC_CH_W];
      walk_row_last <= cmd_pool_fwd ? {1'b0, cmd_rows[QN_F_VEC_H_W-1:1]} : cmd_rows;
      walk_col_last <= cmd_cols;
      a_ptr <= cmd_vseq_cmd[QN_F_VEC_A_LSB+:AW];
      b_ptr <= cmd_vseq_cmd[QN_F_VEC_B_LSB+:AW];
      c_ptr <= cmd_vseq_cmd[QN_F_VEC_C_LSB+:AW];
      a_row_ptr <= cmd_vseq_cmd[QN_F_VEC_A_LSB+:AW];
      b_row_ptr <= cmd_vseq_cmd[QN_F_VEC_B_LSB+:AW];
      channel <= {QN_F_VEC_CH_W{1'b0}};
      row <= {QN_F_VEC_H_W{1'b0}};
      group <= {GROUP_INDEX_W{1'b0}};
      chunk <= 1'b0;
      channel_words <= 2'd0;
    end else if (walk_emit) begin
      chunk <= !chunk_final;
      if (group_done) begin
        port_parity <= port_parity ^ group_words[0];
        a_ptr <= a_next;
        b_ptr <= b_next;
        c_ptr <= c_ptr + {{(AW - 2) {1'b0}}, c_step};
        if (row_end && walk_pool_fwd) a_ptr <= a_next + walk_row_words;
        // the first row of a window pair goes back to read the same pooled words again
        if (row_end && walk_pool_bwd && !row[0]) begin
          a_ptr <= a_row_ptr;
          b_ptr <= b_row_ptr;
        end
        if (row_end && walk_pool_bwd && row[0]) begin
          a_row_ptr <= a_next;
          b_row_ptr <= b_next;
        end
        channel_words <= group_last ? 2'd0 : channel_words + a_step;
        if (!row_end) begin
          group <= group + 1'b1;
        end else begin
          group <= {GROUP_INDEX_W{1'b0}};
          if (!group_last) begin
            row <= row + 1'b1;
          end else begin
            row <= {QN_F_VEC_H_W{1'b0}};
            channel  <= channel + 1'b1;
            if (cmd_end) walk_busy <= 1'b0;
          end
        end
      end
    end
  end

  // Read ports
  wire [1:0] return_valid;
  wire [1:0] return_ready;
  wire [WW-1:0] return_data[0:1];

  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_port
      qn_vseq_port u_port (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(port_push_valid[port]),
          .push_ready(port_push_ready[port]),
          .push_addr (port_push_addr[port]),
          .rd_req    (vseq_spad_rd_req[port]),
          .rd_addr   (vseq_spad_rd_addr[port*AW+:AW]),
          .rd_gnt    (spad_vseq_rd_gnt[port]),
          .rd_valid  (spad_vseq_rd_valid[port]),
          .rd_data   (spad_vseq_rd_data[port*WW+:WW]),
          .pop_valid (return_valid[port]),
          .pop_ready (return_ready[port]),
          .pop_data  (return_data[port])
      );
    end
  endgenerate

  // Group descriptors
  wire desc_valid;
  wire desc_pop;
  wire [DESC_W-1:0] desc;

  /* verilator lint_off PINCONNECTEMPTY */
  // The fill count is not needed.
  qn_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(walk_emit && !chunk),
      .push_ready(desc_push_ready),
      .push_data (desc_in),
      .pop_valid (desc_valid),
      .pop_ready (desc_pop),
      .pop_data  (desc),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Collect chunks
  reg collect_chunk;
  reg staged_full;
  reg [DESC_W-1:0] staged_desc;
  reg [WW-1:0] staged_word[0:3];

  wire head_parity = desc[DESC_PARITY];
  wire head_a_hi = desc[DESC_A_HI];
  wire head_b_lo = desc[DESC_B_LO];
  wire head_b_hi = desc[DESC_B_HI];
  wire [2:0] head_words = 3'd1 + {2'd0, head_a_hi} + {2'd0, head_b_lo} + {2'd0, head_b_hi};
  wire [1:0] take_first_role = !collect_chunk ? ROLE_A_LO : (head_a_hi ? ROLE_B_LO : ROLE_B_HI);
  wire [1:0] take_second_role = collect_chunk ? ROLE_B_HI : (head_a_hi ? ROLE_A_HI : ROLE_B_LO);
  wire take_has_second = collect_chunk ? (head_words == 3'd4) : (head_words >= 3'd2);
  wire take_final = collect_chunk || (head_words <= 3'd2);

  wire staged_move = staged_full && (!vseq_vec_valid || vec_vseq_ready);
  wire first_ready = head_parity ? return_valid[1] : return_valid[0];
  wire second_ready = head_parity ? return_valid[0] : return_valid[1];
  wire take = desc_valid && (!staged_full || staged_move) && first_ready &&
      (!take_has_second || second_ready);
  wire [WW-1:0] first_data = head_parity ? return_data[1] : return_data[0];
  wire [WW-1:0] second_data = head_parity ? return_data[0] : return_data[1];

  assign return_ready[0] = take && (!head_parity || take_has_second);
  assign return_ready[1] = take && (head_parity || take_has_second);
  assign desc_pop = take && take_final;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_chunk <= 1'b0;
      staged_full  <= 1'b0;
    end else begin
      if (take) collect_chunk <= !take_final;
      if (desc_pop) staged_full <= 1'b1;
      else if (staged_move) staged_full <= 1'b0;
    end
  end

  integer role;
  always @(posedge clk) begin
    if (desc_pop) staged_desc <= desc;
    for (role = 0; role < 4; role = role + 1) begin
      if (take && (take_first_role == role[1:0])) staged_word[role] <= first_data;
      else if (take && take_has_second && (take_second_role == role[1:0]))
        staged_word[role] <= second_data;
    end
  end

  // Widen to FP32
  wire staged_a_fp32 = staged_desc[DESC_A_FP32];
  wire staged_b_fp32 = staged_desc[DESC_B_FP32];
  wire [3:0] staged_b_lane = staged_desc[DESC_B_LANE+:4];
  wire [FP32_W-1:0] bias_fp32 = staged_word[ROLE_B_LO][staged_b_lane[2:0]*FP32_W+:FP32_W];
  wire [BF16_W-1:0] bias_bf16 = staged_word[ROLE_B_LO][staged_b_lane*BF16_W+:BF16_W];
  wire [FP32_W-1:0] bias_value = staged_b_fp32 ? bias_fp32 : {bias_bf16, {BF16_W{1'b0}}};

  wire [7:0] staged_op = staged_desc[DESC_OP+:8];
  wire staged_pool_bwd = (staged_op == QN_OP_MAXPOOL_BWD) || (staged_op == QN_OP_AVGPOOL_BWD);
  wire staged_upper = staged_desc[DESC_UPPER];
  wire staged_odd = staged_desc[DESC_ODD];

  reg [GROUP*FP32_W-1:0] wide_a;
  reg [GROUP*FP32_W-1:0] wide_b;
  reg [3:0] pooled;
  reg [MASK_W-1:0] window;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < GROUP; lane = lane + 1) begin
      // pooled element and window position of full-size lane
      pooled = {staged_upper, lane[3:1]};
      window = {staged_odd, lane[0]};

      if (staged_pool_bwd && !staged_a_fp32)
        wide_a[lane*FP32_W+:FP32_W] =
            {staged_word[ROLE_A_LO][pooled*BF16_W+:BF16_W], {BF16_W{1'b0}}};
      else if (staged_pool_bwd)
        wide_a[lane*FP32_W+:FP32_W] = staged_word[ROLE_A_LO][lane/2*FP32_W+:FP32_W];
      else if (!staged_a_fp32)
        wide_a[lane*FP32_W+:FP32_W] =
            {staged_word[ROLE_A_LO][lane*BF16_W+:BF16_W], {BF16_W{1'b0}}};
      else if (lane < HALF)
        wide_a[lane*FP32_W+:FP32_W] = staged_word[ROLE_A_LO][lane*FP32_W+:FP32_W];
      else wide_a[lane*FP32_W+:FP32_W] = staged_word[ROLE_A_HI][(lane-HALF)*FP32_W+:FP32_W];

      // MAXPOOL_BWD turns the mask into B > 0 at the chosen position
      if (staged_pool_bwd)
        wide_b[lane*FP32_W+:FP32_W] =
            (staged_word[ROLE_B_LO][pooled*BF16_W+:MASK_W] == window) ? FP32_ONE : {FP32_W{1'b0}};
      else if (staged_desc[DESC_BIAS]) wide_b[lane*FP32_W+:FP32_W] = bias_value;
      else if (!staged_b_fp32)
        wide_b[lane*FP32_W+:FP32_W] =
            {staged_word[ROLE_B_LO][lane*BF16_W+:BF16_W], {BF16_W{1'b0}}};
      else if (lane < HALF)
        wide_b[lane*FP32_W+:FP32_W] = staged_word[ROLE_B_LO][lane*FP32_W+:FP32_W];
      else wide_b[lane*FP32_W+:FP32_W] = staged_word[ROLE_B_HI][(lane-HALF)*FP32_W+:FP32_W];
    end
  end

  // Transfer to the vector unit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vseq_vec_valid <= 1'b0;
    else if (staged_move) vseq_vec_valid <= 1'b1;
    else if (vec_vseq_ready) vseq_vec_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (staged_move) begin
      vseq_vec_op <= staged_desc[DESC_OP+:8];
      vseq_vec_tag <= staged_desc[DESC_TAG+:3];
      vseq_vec_imm <= staged_desc[DESC_IMM+:32];
      vseq_vec_a <= wide_a;
      vseq_vec_b <= wide_b;
      vseq_vec_act <= staged_desc[DESC_ACT+:16];
      vseq_vec_c_addr <= staged_desc[DESC_C_ADDR+:AW];
      vseq_vec_c_fp32 <= staged_desc[DESC_C_FP32];
      vseq_vec_c_lane <= staged_desc[DESC_C_LANE+:4];
      vseq_vec_sum_base <= staged_desc[DESC_SUM_BASE+:2];
      vseq_vec_group_first <= staged_desc[DESC_FIRST];
      vseq_vec_group_last <= staged_desc[DESC_LAST];
      vseq_vec_cmd_last <= staged_desc[DESC_CMD_LAST];
    end
  end

endmodule
