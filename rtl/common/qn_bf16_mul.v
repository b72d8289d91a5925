// BF16 times BF16 into FP32 in two stages. The first stage normalizes subnormal inputs and forms
// the 8x8 significand product, which always fits the FP32 significand. The second stage only
// rounds when the result falls below the normal range or overflows.
module qn_bf16_mul (
    input  wire        clk,
    input  wire        en,
    input  wire [15:0] in_a,
    input  wire [15:0] in_b,
    output wire [31:0] out_product
);

  // Shared constants, most of them unused in a datapath module
  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EXP_W = 8;
  localparam integer MANT_W = 7;
  localparam integer SIG_W = MANT_W + 1;
  localparam integer PROD_W = 2 * SIG_W;
  localparam integer F32_SIG_W = 24;
  localparam integer EXT_W = F32_SIG_W + 2;
  localparam integer ESUM_W = 10;
  localparam integer SHIFT_W = 5;
  localparam integer LZ_W = 4;
  localparam [EXP_W-1:0] EXP_ONES = {EXP_W{1'b1}};
  localparam [ESUM_W-1:0] EXP_BIAS = 10'd127;
  localparam [ESUM_W-1:0] EXP_OVERFLOW = 10'd255;
  localparam [31:0] FP32_INF = 32'h7F80_0000;

  function [LZ_W-1:0] lead_zeros;
    input [SIG_W-1:0] value;
    integer i;
    begin
      lead_zeros = SIG_W[LZ_W-1:0];
      for (i = 0; i < SIG_W; i = i + 1) begin
        if (value[i]) lead_zeros = SIG_W[LZ_W-1:0] - 1'b1 - i[LZ_W-1:0];
      end
    end
  endfunction

  // Unpack
  wire [EXP_W-1:0] exp_a = in_a[14:7];
  wire [EXP_W-1:0] exp_b = in_b[14:7];
  wire [MANT_W-1:0] mant_a = in_a[6:0];
  wire [MANT_W-1:0] mant_b = in_b[6:0];

  wire nan_a = (exp_a == EXP_ONES) && (mant_a != 0);
  wire nan_b = (exp_b == EXP_ONES) && (mant_b != 0);
  wire inf_a = (exp_a == EXP_ONES) && (mant_a == 0);
  wire inf_b = (exp_b == EXP_ONES) && (mant_b == 0);
  wire zero_a = (exp_a == 0) && (mant_a == 0);
  wire zero_b = (exp_b == 0) && (mant_b == 0);

  // Normalize inputs and multiply
  wire [SIG_W-1:0] sig_a = {exp_a != 0, mant_a};
  wire [SIG_W-1:0] sig_b = {exp_b != 0, mant_b};
  wire [LZ_W-1:0] zeros_a = lead_zeros(sig_a);
  wire [LZ_W-1:0] zeros_b = lead_zeros(sig_b);
  wire [SIG_W-1:0] norm_a = sig_a << zeros_a;
  wire [SIG_W-1:0] norm_b = sig_b << zeros_b;
  wire [ESUM_W-1:0] eexp_a = ((exp_a == 0) ? 10'd1 : {2'b00, exp_a}) - {6'd0, zeros_a};
  wire [ESUM_W-1:0] eexp_b = ((exp_b == 0) ? 10'd1 : {2'b00, exp_b}) - {6'd0, zeros_b};

  reg [PROD_W-1:0] prod_s0;
  reg [ESUM_W-1:0] exp_sum_s0;
  reg sign_s0;
  reg nan_s0;
  reg inf_s0;
  reg zero_s0;

  always @(posedge clk) begin
    if (en) begin
      prod_s0 <= norm_a * norm_b;
      exp_sum_s0 <= eexp_a + eexp_b - EXP_BIAS;
      sign_s0 <= in_a[15] ^ in_b[15];
      nan_s0 <= nan_a | nan_b | (inf_a & zero_b) | (zero_a & inf_b);
      inf_s0 <= inf_a | inf_b;
      zero_s0 <= zero_a | zero_b;
    end
  end

  // Normalize, denormalize and round
  wire [PROD_W-1:0] prod_norm = prod_s0[PROD_W-1] ? prod_s0 : {prod_s0[PROD_W-2:0], 1'b0};
  wire [ESUM_W-1:0] res_exp = exp_sum_s0 + {9'd0, prod_s0[PROD_W-1]};
  wire res_exp_negative = res_exp[ESUM_W-1];
  wire res_tiny = res_exp_negative || (res_exp == 0);
  wire res_overflow = !res_exp_negative && (res_exp >= EXP_OVERFLOW);
  wire [EXT_W-1:0] res_ext = {prod_norm, {(EXT_W - PROD_W) {1'b0}}};

  wire [ESUM_W-1:0] tiny_amount = 10'd1 - res_exp;
  wire [SHIFT_W-1:0] tiny_shift = (tiny_amount[ESUM_W-1:SHIFT_W] != 0) ? {SHIFT_W{1'b1}} :
                                                                        tiny_amount[SHIFT_W-1:0];
  wire [EXT_W-1:0] tiny_shifted = res_ext >> tiny_shift;
  wire tiny_lost = |(res_ext & ~({EXT_W{1'b1}} << tiny_shift));

  wire [30:0] unrounded = res_tiny ? {7'd0, tiny_shifted[EXT_W-1:2]} :
                                     {res_exp[EXP_W-1:0], res_ext[EXT_W-2:2]};
  wire guard = res_tiny & tiny_shifted[1];
  wire sticky = res_tiny & (tiny_shifted[0] | tiny_lost);
  wire round_up = guard & (sticky | unrounded[0]);
  wire [30:0] rounded = unrounded + {30'd0, round_up};

  reg [31:0] product_s1;

  always @(posedge clk) begin
    if (en) begin
      if (nan_s0) product_s1 <= QN_FP32_QNAN;
      else if (inf_s0 || (!zero_s0 && res_overflow)) product_s1 <= {sign_s0, FP32_INF[30:0]};
      else if (zero_s0) product_s1 <= {sign_s0, 31'd0};
      else product_s1 <= {sign_s0, rounded};
    end
  end

  assign out_product = product_s1;

endmodule
