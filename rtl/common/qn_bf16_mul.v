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
  localparam [ESUM_W-1:0] EXP_BIAS = 10'd127;
  localparam [ESUM_W-1:0] EXP_OVERFLOW = 10'd255;
  localparam [31:0] FP32_INF = 32'h7F80_0000;

  // Unpack
  wire sign_a;
  wire sign_b;
  wire nan_a;
  wire nan_b;
  wire inf_a;
  wire inf_b;
  wire zero_a;
  wire zero_b;
  wire [SIG_W-1:0] norm_a;
  wire [SIG_W-1:0] norm_b;
  wire [ESUM_W-1:0] eexp_a;
  wire [ESUM_W-1:0] eexp_b;

  qn_fp_unpack #(
      .MANT_W(MANT_W)
  ) u_unpack_a (
      .in_value(in_a),
      .out_sign(sign_a),
      .out_nan (nan_a),
      .out_inf (inf_a),
      .out_zero(zero_a),
      .out_sig (norm_a),
      .out_exp (eexp_a)
  );

  qn_fp_unpack #(
      .MANT_W(MANT_W)
  ) u_unpack_b (
      .in_value(in_b),
      .out_sign(sign_b),
      .out_nan (nan_b),
      .out_inf (inf_b),
      .out_zero(zero_b),
      .out_sig (norm_b),
      .out_exp (eexp_b)
  );

  // Multiply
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
      sign_s0 <= sign_a ^ sign_b;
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
