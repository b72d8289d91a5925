// Non-finite count and overflow flag of one scratchpad word
module qn_wb_screen (
    word,
    format,
    grad,
    overflow_exp,
    overflow_disabled,
    numeric,
    nonfinite,
    overflow
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FORMAT_W = 2;
  localparam integer EXP_W = 8;
  localparam integer BF16_VALUES = QN_WORD_W / 16;
  localparam integer FP32_VALUES = QN_WORD_W / 32;
  localparam integer NONFINITE_W = $clog2(BF16_VALUES + 1);
  localparam integer BF16_EXP_LSB = 7;
  localparam integer FP32_EXP_LSB = 23;
  localparam [EXP_W-1:0] EXP_ONES = {EXP_W{1'b1}};

  input wire [QN_WORD_W-1:0] word;
  input wire [FORMAT_W-1:0] format;
  input wire grad;
  input wire [EXP_W-1:0] overflow_exp;
  input wire overflow_disabled;
  output wire numeric;
  output reg [NONFINITE_W-1:0] nonfinite;
  output wire overflow;

  integer i;

  wire is_bf16 = (format == QN_FMT_BF16);
  wire is_fp32 = (format == QN_FMT_FP32);

  assign numeric = is_bf16 || is_fp32;

  // exponent fields of both layouts
  reg [BF16_VALUES-1:0] bf16_inf_nan;
  reg [BF16_VALUES-1:0] bf16_big;
  reg [FP32_VALUES-1:0] fp32_inf_nan;
  reg [FP32_VALUES-1:0] fp32_big;
  reg [      EXP_W-1:0] exp_field;

  always @(*) begin
    for (i = 0; i < BF16_VALUES; i = i + 1) begin
      exp_field       = word[i*16+BF16_EXP_LSB+:EXP_W];
      bf16_inf_nan[i] = (exp_field == EXP_ONES);
      bf16_big[i]     = (exp_field != EXP_ONES) && (exp_field >= overflow_exp);
    end
    for (i = 0; i < FP32_VALUES; i = i + 1) begin
      exp_field       = word[i*32+FP32_EXP_LSB+:EXP_W];
      fp32_inf_nan[i] = (exp_field == EXP_ONES);
      fp32_big[i]     = (exp_field != EXP_ONES) && (exp_field >= overflow_exp);
    end
  end

  // count
  always @(*) begin
    nonfinite = {NONFINITE_W{1'b0}};
    for (i = 0; i < BF16_VALUES; i = i + 1) begin
      nonfinite = nonfinite + {{(NONFINITE_W - 1) {1'b0}}, (is_bf16 && bf16_inf_nan[i])};
    end
    for (i = 0; i < FP32_VALUES; i = i + 1) begin
      nonfinite = nonfinite + {{(NONFINITE_W - 1) {1'b0}}, (is_fp32 && fp32_inf_nan[i])};
    end
  end

  assign overflow = grad && !overflow_disabled &&
      ((is_bf16 && (|bf16_big)) || (is_fp32 && (|fp32_big)));

endmodule
