// Channel reduction of BIAS_GRAD. The 32 partial sums of a finished channel are loaded at once and
// combined in place by one adder, level by level as ((P0 + P1) + (P2 + P3)) + ..., then the bias
// is added. An operation issues when both of its operands have come back from the adder. Results
// are rounded to the output format and collected into the output word lane by lane.
module qn_vec_tree (
    clk,
    rst_n,
    load,
    load_sums,
    load_bias,
    load_addr,
    load_lane,
    load_fp32,
    load_emit,
    load_last,
    load_tag,
    busy,
    word_valid,
    word_addr,
    word_data,
    word_fp32,
    word_last,
    word_tag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUMS = 32;
  localparam integer SUM_INDEX_W = $clog2(SUMS);
  localparam integer PAIR_INDEX_W = SUM_INDEX_W - 1;
  localparam integer LEVELS = SUM_INDEX_W;
  localparam integer LEVEL_W = 3;
  localparam integer LANE_W = 4;
  localparam integer FP32_W = QN_FP32_W;
  localparam integer AW = QN_SPAD_AW;
  localparam integer ADD_LAT = QN_FADD_LAT;

  localparam [LEVEL_W-1:0] LEVEL_FIRST = 1;
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [31:0] LEVELS_U = LEVELS;
  localparam [LEVEL_W-1:0] LEVEL_LAST = LEVELS_U[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_BIAS = LEVEL_LAST + LEVEL_ONE;
  localparam [PAIR_INDEX_W-1:0] PAIR_ONE = 1;
  localparam [PAIR_INDEX_W-1:0] PAIR_LAST = {PAIR_INDEX_W{1'b1}};
  localparam [SUM_INDEX_W-1:0] SUM_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire load;
  input wire [SUMS*FP32_W-1:0] load_sums;
  input wire [FP32_W-1:0] load_bias;
  input wire [AW-1:0] load_addr;
  input wire [LANE_W-1:0] load_lane;
  input wire load_fp32;
  input wire load_emit;
  input wire load_last;
  input wire [QN_TAG_W-1:0] load_tag;
  output reg busy;
  output reg word_valid;
  output reg [AW-1:0] word_addr;
  output reg [QN_WORD_W-1:0] word_data;
  output reg word_fp32;
  output reg word_last;
  output reg [QN_TAG_W-1:0] word_tag;

  reg [FP32_W-1:0] sums[0:SUMS-1];
  reg [SUMS-1:0] ready;
  reg running;
  reg [LEVEL_W-1:0] level;
  reg [PAIR_INDEX_W-1:0] pair;
  reg [FP32_W-1:0] bias;
  reg [AW-1:0] word_address;
  reg [LANE_W-1:0] lane;
  reg fp32;
  reg emit;
  reg last;
  reg [QN_TAG_W-1:0] tag;

  // next operation
  wire [SUM_INDEX_W-1:0] target = {1'b0, pair} << level;
  wire [SUM_INDEX_W-1:0] partner = target | (SUM_ONE << (level - LEVEL_ONE));
  wire at_bias = (level == LEVEL_BIAS);
  wire [PAIR_INDEX_W-1:0] level_last_pair = PAIR_LAST >> (level - LEVEL_ONE);
  wire can_issue = running && (at_bias ? ready[0] : (ready[target] && ready[partner]));

  reg op_valid_s0;
  reg op_bias_s0;
  reg [SUM_INDEX_W-1:0] op_target_s0;
  reg [FP32_W-1:0] op_a_s0;
  reg [FP32_W-1:0] op_b_s0;

  always @(posedge clk) begin
    op_target_s0 <= target;
    op_a_s0      <= at_bias ? bias : sums[target];
    op_b_s0      <= at_bias ? sums[0] : sums[partner];
  end

  // adder and its return
  wire [FP32_W-1:0] sum_out;
  reg [ADD_LAT-1:0] return_valid_pipe;
  reg [ADD_LAT-1:0] return_bias_pipe;
  reg [SUM_INDEX_W*ADD_LAT-1:0] return_target_pipe;

  qn_fp_add u_add (
      .clk    (clk),
      .en     (1'b1),
      .in_a   (op_a_s0),
      .in_b   (op_b_s0),
      .out_sum(sum_out)
  );

  wire return_valid = return_valid_pipe[ADD_LAT-1];
  wire return_bias = return_bias_pipe[ADD_LAT-1];
  wire [SUM_INDEX_W-1:0] return_target = return_target_pipe[SUM_INDEX_W*ADD_LAT-1-:SUM_INDEX_W];

  integer entry;
  always @(posedge clk) begin
    return_target_pipe <= {return_target_pipe[SUM_INDEX_W*(ADD_LAT-1)-1:0], op_target_s0};
    if (load) begin
      for (entry = 0; entry < SUMS; entry = entry + 1)
        sums[entry] <= load_sums[entry*FP32_W+:FP32_W];
    end else if (return_valid && !return_bias) begin
      sums[return_target] <= sum_out;
    end
  end

  // sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy              <= 1'b0;
      running           <= 1'b0;
      ready             <= {SUMS{1'b0}};
      level             <= LEVEL_FIRST;
      pair              <= {PAIR_INDEX_W{1'b0}};
      op_valid_s0       <= 1'b0;
      op_bias_s0        <= 1'b0;
      return_valid_pipe <= {ADD_LAT{1'b0}};
      return_bias_pipe  <= {ADD_LAT{1'b0}};
    end else begin
      op_valid_s0       <= can_issue;
      op_bias_s0        <= can_issue && at_bias;
      return_valid_pipe <= {return_valid_pipe[ADD_LAT-2:0], op_valid_s0};
      return_bias_pipe  <= {return_bias_pipe[ADD_LAT-2:0], op_bias_s0};
      if (load) begin
        busy    <= 1'b1;
        running <= 1'b1;
        ready   <= {SUMS{1'b1}};
        level   <= LEVEL_FIRST;
        pair    <= {PAIR_INDEX_W{1'b0}};
      end else begin
        if (can_issue) begin
          ready[target] <= 1'b0;
          if (at_bias) begin
            running <= 1'b0;
          end else if (pair == level_last_pair) begin
            pair  <= {PAIR_INDEX_W{1'b0}};
            level <= (level == LEVEL_LAST) ? LEVEL_BIAS : level + LEVEL_ONE;
          end else begin
            pair <= pair + PAIR_ONE;
          end
        end
        if (return_valid && !return_bias) ready[return_target] <= 1'b1;
        if (return_valid && return_bias) busy <= 1'b0;
      end
    end
  end

  // output word
  wire [QN_BF16_W-1:0] result_bf16;

  qn_f32_to_bf16 u_round (
      .in_value (sum_out),
      .out_value(result_bf16)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_data  <= {QN_WORD_W{1'b0}};
    end else begin
      word_valid <= return_valid && return_bias && emit;
      if (word_valid) word_data <= {QN_WORD_W{1'b0}};
      if (return_valid && return_bias) begin
        if (fp32) word_data[lane[LANE_W-2:0]*FP32_W+:FP32_W] <= sum_out;
        else word_data[lane*QN_BF16_W+:QN_BF16_W] <= result_bf16;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      bias         <= load_bias;
      word_address <= load_addr;
      lane         <= load_lane;
      fp32         <= load_fp32;
      emit         <= load_emit;
      last         <= load_last;
      tag          <= load_tag;
    end
    word_addr <= word_address;
    word_fp32 <= fp32;
    word_last <= last;
    word_tag  <= tag;
  end

endmodule
