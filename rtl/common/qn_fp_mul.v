// FP32 multiply in five stages: unpack, partial products, product sum, normalize, round.
// Subnormal inputs are normalized first, so the 48-bit product always has its leading one in one
// of its top two bits. We form the product from two 24x12 halves and add them in the next stage,
// because a full 24x24 array does not fit one cycle. Results below the normal range are shifted
// right with sticky collection, and the round increment gets a stage of its own.
module qn_fp_mul (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] in_a,
    input  wire [31:0] in_b,
    output wire [31:0] out_product
);

  // Shared constants, most of them unused in a datapath module
  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EXP_W = 8;
  localparam integer MANT_W = 23;
  localparam integer SIG_W = MANT_W + 1;
  localparam integer HALF_W = SIG_W / 2;
  localparam integer PART_W = SIG_W + HALF_W;
  localparam integer PROD_W = 2 * SIG_W;
  localparam integer EXT_W = SIG_W + 2;
  localparam integer ESUM_W = 10;
  localparam integer SHIFT_W = 5;
  localparam [ESUM_W-1:0] EXP_BIAS = 10'd127;
  localparam [ESUM_W-1:0] EXP_OVERFLOW = 10'd255;
  localparam [ESUM_W-1:0] EXP_ONE = 10'd1;
  localparam [31:0] FP32_INF = 32'h7F80_0000;

  // Result exponent checks, for a product with or without a carry into its top bit
  function [SHIFT_W+1:0] exp_checks;
    input [ESUM_W-1:0] res_exp;
    reg [ESUM_W-1:0] tiny_amount;
    reg negative;
    begin
      negative = res_exp[ESUM_W-1];
      tiny_amount = EXP_ONE - res_exp;
      exp_checks[SHIFT_W+1] = negative || (res_exp == 0);
      exp_checks[SHIFT_W] = !negative && (res_exp >= EXP_OVERFLOW);
      exp_checks[SHIFT_W-1:0] = (tiny_amount[ESUM_W-1:SHIFT_W] != 0) ? {SHIFT_W{1'b1}} :
                                                                       tiny_amount[SHIFT_W-1:0];
    end
  endfunction

  // Unpack
  wire sign_a;
  wire sign_b;
  wire nan_a;
  wire nan_b;
  wire inf_a;
  wire inf_b;
  wire zero_a;
  wire zero_b;
  wire [SIG_W-1:0] sig_a;
  wire [SIG_W-1:0] sig_b;
  wire [ESUM_W-1:0] exp_a;
  wire [ESUM_W-1:0] exp_b;

  qn_fp_unpack #(
      .MANT_W(MANT_W)
  ) u_unpack_a (
      .in_value(in_a),
      .out_sign(sign_a),
      .out_nan (nan_a),
      .out_inf (inf_a),
      .out_zero(zero_a),
      .out_sig (sig_a),
      .out_exp (exp_a)
  );

  qn_fp_unpack #(
      .MANT_W(MANT_W)
  ) u_unpack_b (
      .in_value(in_b),
      .out_sign(sign_b),
      .out_nan (nan_b),
      .out_inf (inf_b),
      .out_zero(zero_b),
      .out_sig (sig_b),
      .out_exp (exp_b)
  );

  reg [SIG_W-1:0] sig_a_s0;
  reg [SIG_W-1:0] sig_b_s0;
  reg [ESUM_W-1:0] exp_a_s0;
  reg [ESUM_W-1:0] exp_b_s0;
  reg sign_s0;
  reg nan_s0;
  reg inf_s0;
  reg zero_s0;

  always @(posedge clk) begin
    if (en) begin
      sig_a_s0 <= sig_a;
      sig_b_s0 <= sig_b;
      exp_a_s0 <= exp_a;
      exp_b_s0 <= exp_b;
      sign_s0  <= sign_a ^ sign_b;
      nan_s0   <= nan_a | nan_b | (inf_a & zero_b) | (zero_a & inf_b);
      inf_s0   <= inf_a | inf_b;
      zero_s0  <= zero_a | zero_b;
    end
  end

  // Partial products
  reg [PART_W-1:0] part_low_s1;
  reg [PART_W-1:0] part_high_s1;
  reg [ESUM_W-1:0] exp_sum_s1;
  reg sign_s1;
  reg nan_s1;
  reg inf_s1;
  reg zero_s1;

  always @(posedge clk) begin
    if (en) begin
      part_low_s1 <= sig_a_s0 * sig_b_s0[HALF_W-1:0];
      part_high_s1 <= sig_a_s0 * sig_b_s0[SIG_W-1:HALF_W];
      exp_sum_s1 <= exp_a_s0 + exp_b_s0 - EXP_BIAS;
      sign_s1 <= sign_s0;
      nan_s1 <= nan_s0;
      inf_s1 <= inf_s0;
      zero_s1 <= zero_s0;
    end
  end

  // Product sum
  wire [ESUM_W-1:0] exp_carry = exp_sum_s1 + EXP_ONE;

  reg [PROD_W-1:0] prod_s2;
  reg [EXP_W-1:0] exp_plain_s2;
  reg [EXP_W-1:0] exp_carry_s2;
  reg [SHIFT_W+1:0] checks_plain_s2;
  reg [SHIFT_W+1:0] checks_carry_s2;
  reg sign_s2;
  reg nan_s2;
  reg inf_s2;
  reg zero_s2;

  always @(posedge clk) begin
    if (en) begin
      prod_s2 <= {{HALF_W{1'b0}}, part_low_s1} + {part_high_s1, {HALF_W{1'b0}}};
      exp_plain_s2 <= exp_sum_s1[EXP_W-1:0];
      exp_carry_s2 <= exp_carry[EXP_W-1:0];
      checks_plain_s2 <= exp_checks(exp_sum_s1);
      checks_carry_s2 <= exp_checks(exp_carry);
      sign_s2 <= sign_s1;
      nan_s2 <= nan_s1;
      inf_s2 <= inf_s1;
      zero_s2 <= zero_s1;
    end
  end

  // Normalize and denormalize
  wire carry = prod_s2[PROD_W-1];
  wire [PROD_W-1:0] prod_norm = carry ? prod_s2 : {prod_s2[PROD_W-2:0], 1'b0};
  wire [EXP_W-1:0] res_exp = carry ? exp_carry_s2 : exp_plain_s2;
  wire [SHIFT_W+1:0] res_checks = carry ? checks_carry_s2 : checks_plain_s2;
  wire res_tiny = res_checks[SHIFT_W+1];
  wire res_overflow = res_checks[SHIFT_W];
  wire [SHIFT_W-1:0] tiny_shift = res_checks[SHIFT_W-1:0];
  wire [EXT_W-1:0] res_ext = {
    prod_norm[PROD_W-1:PROD_W-SIG_W], prod_norm[PROD_W-SIG_W-1], |prod_norm[PROD_W-SIG_W-2:0]
  };

  wire [EXT_W-1:0] tiny_shifted = res_ext >> tiny_shift;
  wire tiny_lost = |(res_ext & ~({EXT_W{1'b1}} << tiny_shift));

  wire [30:0] unrounded = res_tiny ? {7'd0, tiny_shifted[EXT_W-1:2]} :
                                     {res_exp, res_ext[EXT_W-2:2]};
  wire guard = res_tiny ? tiny_shifted[1] : res_ext[1];
  wire sticky = res_tiny ? (tiny_shifted[0] | tiny_lost) : res_ext[0];

  reg [30:0] unrounded_s3;
  reg round_up_s3;
  reg sign_s3;
  reg nan_s3;
  reg inf_s3;
  reg zero_s3;

  always @(posedge clk) begin
    if (en) begin
      unrounded_s3 <= unrounded;
      round_up_s3 <= guard & (sticky | unrounded[0]);
      sign_s3 <= sign_s2;
      nan_s3 <= nan_s2;
      inf_s3 <= inf_s2 || (!zero_s2 && res_overflow);
      zero_s3 <= zero_s2;
    end
  end

  // Round
  wire [30:0] rounded = unrounded_s3 + {30'd0, round_up_s3};

  reg  [31:0] product_s4;

  always @(posedge clk) begin
    if (en) begin
      if (nan_s3) product_s4 <= QN_FP32_QNAN;
      else if (inf_s3) product_s4 <= {sign_s3, FP32_INF[30:0]};
      else if (zero_s3) product_s4 <= {sign_s3, 31'd0};
      else product_s4 <= {sign_s3, rounded};
    end
  end

  assign out_product = product_s4;

endmodule
