// Floating-point modules side by side for the unit testbench
module tb_fp_top (
    input  logic        clk,
    input  logic        en,
    input  logic [15:0] bmul_a,
    input  logic [15:0] bmul_b,
    output logic [31:0] bmul_product,
    input  logic [31:0] add_a,
    input  logic [31:0] add_b,
    output logic [31:0] add_sum,
    input  logic [31:0] mul_a,
    input  logic [31:0] mul_b,
    output logic [31:0] mul_product,
    input  logic [31:0] cvt_in,
    output logic [15:0] cvt_out,
    output logic [ 7:0] bmul_latency,
    output logic [ 7:0] add_latency,
    output logic [ 7:0] mul_latency
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  assign bmul_latency = 8'(QN_BMUL_LAT);
  assign add_latency = 8'(QN_FADD_LAT);
  assign mul_latency = 8'(QN_FMUL_LAT);

  qn_bf16_mul u_bmul (
      .clk        (clk),
      .en         (en),
      .in_a       (bmul_a),
      .in_b       (bmul_b),
      .out_product(bmul_product)
  );

  qn_fp_add u_add (
      .clk    (clk),
      .en     (en),
      .in_a   (add_a),
      .in_b   (add_b),
      .out_sum(add_sum)
  );

  qn_fp_mul u_mul (
      .clk        (clk),
      .en         (en),
      .in_a       (mul_a),
      .in_b       (mul_b),
      .out_product(mul_product)
  );

  qn_f32_to_bf16 u_cvt (
      .in_value (cvt_in),
      .out_value(cvt_out)
  );

endmodule
