// FP32 to BF16, round to nearest even
module qn_f32_to_bf16 (
    input  wire [31:0] in_value,
    output wire [15:0] out_value
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [7:0] EXP_ONES = 8'hFF;

  wire is_nan = (in_value[30:23] == EXP_ONES) && (in_value[22:0] != 0);

  // A carry out of the mantissa moves into the exponent, which turns the largest finite values
  // into infinity as required.
  wire round_up = in_value[15] & ((|in_value[14:0]) | in_value[16]);
  wire [15:0] rounded = in_value[31:16] + {15'd0, round_up};

  assign out_value = is_nan ? QN_BF16_QNAN : rounded;

endmodule
