// FP32 add in four stages: align, add, normalize, round. We swap the operands on exponent only,
// so an equal-exponent subtraction can go negative, and the add stage computes both differences
// to avoid a second carry chain. The aligned operand carries guard, round and sticky bits.
module qn_fp_add (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] in_a,
    input  wire [31:0] in_b,
    output wire [31:0] out_sum
);

  // Shared constants, most of them unused in a datapath module
  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EXP_W = 8;
  localparam integer MANT_W = 23;
  localparam integer SIG_W = MANT_W + 1;
  localparam integer EXT_W = SIG_W + 3;
  localparam integer SUM_W = EXT_W + 1;
  localparam integer SHIFT_W = 5;
  localparam [EXP_W-1:0] EXP_ONES = {EXP_W{1'b1}};
  localparam [31:0] FP32_INF = 32'h7F80_0000;

  function [SHIFT_W-1:0] lead_zeros;
    input [EXT_W-1:0] value;
    integer i;
    begin
      lead_zeros = EXT_W[SHIFT_W-1:0];
      for (i = 0; i < EXT_W; i = i + 1) begin
        if (value[i]) lead_zeros = EXT_W[SHIFT_W-1:0] - 1'b1 - i[SHIFT_W-1:0];
      end
    end
  endfunction

  // Unpack
  wire [EXP_W-1:0] exp_a = in_a[30:23];
  wire [EXP_W-1:0] exp_b = in_b[30:23];
  wire [MANT_W-1:0] mant_a = in_a[22:0];
  wire [MANT_W-1:0] mant_b = in_b[22:0];
  wire sign_a = in_a[31];
  wire sign_b = in_b[31];

  wire nan_a = (exp_a == EXP_ONES) && (mant_a != 0);
  wire nan_b = (exp_b == EXP_ONES) && (mant_b != 0);
  wire inf_a = (exp_a == EXP_ONES) && (mant_a == 0);
  wire inf_b = (exp_b == EXP_ONES) && (mant_b == 0);

  wire [EXP_W-1:0] eexp_a = (exp_a == 0) ? 8'd1 : exp_a;
  wire [EXP_W-1:0] eexp_b = (exp_b == 0) ? 8'd1 : exp_b;
  wire [SIG_W-1:0] sig_a = {exp_a != 0, mant_a};
  wire [SIG_W-1:0] sig_b = {exp_b != 0, mant_b};

  // Align
  wire a_big = (eexp_a >= eexp_b);
  wire [EXP_W-1:0] exp_diff = a_big ? (eexp_a - eexp_b) : (eexp_b - eexp_a);
  wire [SHIFT_W-1:0] align_shift = (exp_diff[EXP_W-1:SHIFT_W] != 0) ? {SHIFT_W{1'b1}} :
                                                                      exp_diff[SHIFT_W-1:0];
  wire [EXT_W-1:0] big_ext = {a_big ? sig_a : sig_b, 3'b000};
  wire [EXT_W-1:0] small_ext = {a_big ? sig_b : sig_a, 3'b000};
  wire [EXT_W-1:0] small_shifted = small_ext >> align_shift;
  wire [EXT_W-1:0] lost_mask = ~({EXT_W{1'b1}} << align_shift);
  wire align_sticky = |(small_ext & lost_mask);

  reg [EXP_W-1:0] exp_s0;
  reg [EXT_W-1:0] big_s0;
  reg [EXT_W-1:0] small_s0;
  reg big_sign_s0;
  reg subtract_s0;
  reg zero_sign_s0;
  reg nan_s0;
  reg inf_s0;
  reg inf_sign_s0;

  always @(posedge clk) begin
    if (en) begin
      exp_s0 <= a_big ? eexp_a : eexp_b;
      big_s0 <= big_ext;
      small_s0 <= {small_shifted[EXT_W-1:1], small_shifted[0] | align_sticky};
      big_sign_s0 <= a_big ? sign_a : sign_b;
      subtract_s0 <= sign_a ^ sign_b;
      zero_sign_s0 <= sign_a & sign_b;
      nan_s0 <= nan_a | nan_b | (inf_a & inf_b & (sign_a ^ sign_b));
      inf_s0 <= inf_a | inf_b;
      inf_sign_s0 <= inf_a ? sign_a : sign_b;
    end
  end

  // Add
  wire [SUM_W-1:0] sum_plus = {1'b0, big_s0} + {1'b0, small_s0};
  wire [SUM_W-1:0] diff_fwd = {1'b0, big_s0} - {1'b0, small_s0};
  wire [SUM_W-1:0] diff_rev = {1'b0, small_s0} - {1'b0, big_s0};
  wire diff_negative = diff_fwd[SUM_W-1];

  reg [SUM_W-1:0] mag_s1;
  reg [EXP_W-1:0] exp_s1;
  reg sign_s1;
  reg zero_sign_s1;
  reg nan_s1;
  reg inf_s1;
  reg inf_sign_s1;

  always @(posedge clk) begin
    if (en) begin
      if (!subtract_s0) mag_s1 <= sum_plus;
      else if (diff_negative) mag_s1 <= diff_rev;
      else mag_s1 <= diff_fwd;
      sign_s1 <= big_sign_s0 ^ (subtract_s0 & diff_negative);
      exp_s1 <= exp_s0;
      zero_sign_s1 <= zero_sign_s0;
      nan_s1 <= nan_s0;
      inf_s1 <= inf_s0;
      inf_sign_s1 <= inf_sign_s0;
    end
  end

  // Normalize
  wire carry_out = mag_s1[SUM_W-1];
  wire [SHIFT_W-1:0] norm_zeros = lead_zeros(mag_s1[EXT_W-1:0]);
  wire [EXP_W-1:0] exp_room = exp_s1 - 1'b1;
  wire [SHIFT_W-1:0] norm_shift = ({3'b000, norm_zeros} > exp_room) ? exp_room[SHIFT_W-1:0] :
                                                                      norm_zeros;
  wire [EXT_W-1:0] norm_left = mag_s1[EXT_W-1:0] << norm_shift;
  wire [EXT_W-1:0] norm_value = carry_out ? {mag_s1[SUM_W-1:2], mag_s1[1] | mag_s1[0]} : norm_left;
  wire [EXP_W:0] norm_exp = carry_out ? ({1'b0, exp_s1} + 1'b1) :
                                        ({1'b0, exp_s1} - {4'b0000, norm_shift});
  wire mag_zero = (mag_s1 == 0);

  reg [EXP_W-1:0] exp_field_s2;
  reg [MANT_W-1:0] mant_s2;
  reg guard_s2;
  reg sticky_s2;
  reg sign_s2;
  reg overflow_s2;
  reg nan_s2;
  reg inf_s2;
  reg inf_sign_s2;

  always @(posedge clk) begin
    if (en) begin
      exp_field_s2 <= norm_value[EXT_W-1] ? norm_exp[EXP_W-1:0] : {EXP_W{1'b0}};
      mant_s2 <= norm_value[EXT_W-2:3];
      guard_s2 <= norm_value[2];
      sticky_s2 <= norm_value[1] | norm_value[0];
      sign_s2 <= mag_zero ? zero_sign_s1 : sign_s1;
      overflow_s2 <= (norm_exp >= {1'b0, EXP_ONES});
      nan_s2 <= nan_s1;
      inf_s2 <= inf_s1;
      inf_sign_s2 <= inf_sign_s1;
    end
  end

  // Round
  wire round_up = guard_s2 & (sticky_s2 | mant_s2[0]);
  wire [30:0] rounded = {exp_field_s2, mant_s2} + {30'd0, round_up};

  reg [31:0] sum_s3;

  always @(posedge clk) begin
    if (en) begin
      if (nan_s2) sum_s3 <= QN_FP32_QNAN;
      else if (inf_s2) sum_s3 <= {inf_sign_s2, FP32_INF[30:0]};
      else if (overflow_s2) sum_s3 <= {sign_s2, FP32_INF[30:0]};
      else sum_s3 <= {sign_s2, rounded};
    end
  end

  assign out_sum = sum_s3;

endmodule
