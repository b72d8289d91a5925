// Multiplier operand unpack: class flags and a normalized significand with its exponent
module qn_fp_unpack #(
    parameter integer MANT_W = 23
) (
    input  wire [MANT_W+8:0] in_value,
    output wire              out_sign,
    output wire              out_nan,
    output wire              out_inf,
    output wire              out_zero,
    output wire [  MANT_W:0] out_sig,
    output wire [       9:0] out_exp
);

  localparam integer EXP_W = 8;
  localparam integer SIG_W = MANT_W + 1;
  localparam integer EXP_EXT_W = 10;
  localparam integer ZEROS_W = $clog2(SIG_W + 1);
  localparam [EXP_W-1:0] EXP_ONES = {EXP_W{1'b1}};
  localparam [EXP_EXT_W-1:0] SUBNORMAL_EXP = 10'd1;

  function [ZEROS_W-1:0] lead_zeros;
    input [SIG_W-1:0] value;
    integer i;
    begin
      lead_zeros = SIG_W[ZEROS_W-1:0];
      for (i = 0; i < SIG_W; i = i + 1) begin
        if (value[i]) lead_zeros = SIG_W[ZEROS_W-1:0] - 1'b1 - i[ZEROS_W-1:0];
      end
    end
  endfunction

  // Fields and class
  wire [ EXP_W-1:0] exp_field = in_value[MANT_W+EXP_W-1:MANT_W];
  wire [MANT_W-1:0] mant = in_value[MANT_W-1:0];

  assign out_sign = in_value[MANT_W+EXP_W];
  assign out_nan  = (exp_field == EXP_ONES) && (mant != 0);
  assign out_inf  = (exp_field == EXP_ONES) && (mant == 0);
  assign out_zero = (exp_field == 0) && (mant == 0);

  // Subnormal inputs are shifted up to a leading one and the exponent goes below 1 to match
  wire [SIG_W-1:0] sig = {exp_field != 0, mant};
  wire [ZEROS_W-1:0] zeros = lead_zeros(sig);
  wire [EXP_EXT_W-1:0] exp_base = (exp_field == 0) ? SUBNORMAL_EXP : {2'b00, exp_field};

  assign out_sig = sig << zeros;
  assign out_exp = exp_base - {{(EXP_EXT_W - ZEROS_W) {1'b0}}, zeros};

endmodule
