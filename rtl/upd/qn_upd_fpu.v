// Shared FP32 multiplier and adder of the update unit with their operand selection. The norm
// sequence has the units whenever it is busy. Otherwise the walker uses them for the step factor,
// pass 2 uses them for the master update, and pass 1 uses them to descale each gradient and to
// circulate the four partial sums. These users never overlap.
module qn_upd_fpu (
    clk,
    pipe_advance,
    norm_busy,
    norm_mul_a,
    norm_mul_b,
    norm_add_a,
    norm_add_b,
    scaling,
    scale_first,
    scale_exp,
    entry_eta,
    clip_factor,
    eta_clip,
    pass_two,
    step_factor,
    grad_s0,
    update_master,
    square_valid,
    square,
    clear_sums,
    mul_product,
    add_sum
);

  `include "qn_params.vh"

  localparam integer FP_BIAS = 127;

  localparam [QN_FP32_W-1:0] FP_NEG_ZERO = 32'h8000_0000;
  localparam [QN_FP32_W-1:0] FP_TWO_POW_MINUS_127 = 32'h0040_0000;
  localparam [QN_LS_EXP_W-1:0] EXP_MAX = 127;
  localparam [QN_LS_EXP_W-1:0] EXP_BIAS = FP_BIAS[QN_LS_EXP_W-1:0];

  input wire clk;
  input wire pipe_advance;

  // norm sequence
  input wire norm_busy;
  input wire [QN_FP32_W-1:0] norm_mul_a;
  input wire [QN_FP32_W-1:0] norm_mul_b;
  input wire [QN_FP32_W-1:0] norm_add_a;
  input wire [QN_FP32_W-1:0] norm_add_b;

  // step factor
  input wire scaling;
  input wire scale_first;
  input wire [QN_LS_EXP_W-1:0] scale_exp;
  input wire [QN_FP32_W-1:0] entry_eta;
  input wire [QN_FP32_W-1:0] clip_factor;
  input wire [QN_FP32_W-1:0] eta_clip;

  // pass 2
  input wire pass_two;
  input wire [QN_FP32_W-1:0] step_factor;
  input wire [QN_FP32_W-1:0] grad_s0;
  input wire [QN_FP32_W-1:0] update_master;

  // pass 1
  input wire square_valid;
  input wire [QN_FP32_W-1:0] square;
  input wire clear_sums;

  output wire [QN_FP32_W-1:0] mul_product;
  output wire [QN_FP32_W-1:0] add_sum;

  // 2^-e, which is subnormal for e = 127
  wire [QN_FP32_EXP_W-1:0] descale_exp = EXP_BIAS - scale_exp;
  wire [QN_FP32_W-1:0] descale_factor = (scale_exp == EXP_MAX) ? FP_TWO_POW_MINUS_127 :
      {1'b0, descale_exp, {QN_FP32_EXP_LSB{1'b0}}};

  // The pass 2 pipeline stalls with pipe_advance, which stays high whenever pass 2 is drained, so
  // the other users see the free-running units they expect.
  reg [QN_FP32_W-1:0] mul_in_a;
  reg [QN_FP32_W-1:0] mul_in_b;
  reg [QN_FP32_W-1:0] add_in_a;
  reg [QN_FP32_W-1:0] add_in_b;

  always @(*) begin
    if (norm_busy) begin
      mul_in_a = norm_mul_a;
      mul_in_b = norm_mul_b;
    end else if (scaling) begin
      // k = -((eta * clip) * 2^-e)
      mul_in_a = scale_first ? entry_eta : eta_clip;
      mul_in_b = scale_first ? clip_factor : descale_factor;
    end else if (pass_two) begin
      mul_in_a = step_factor;
      mul_in_b = grad_s0;
    end else begin
      mul_in_a = grad_s0;
      mul_in_b = descale_factor;
    end
  end

  always @(*) begin
    if (norm_busy) begin
      add_in_a = norm_add_a;
      add_in_b = norm_add_b;
    end else if (pass_two) begin
      add_in_a = update_master;
      add_in_b = mul_product;
    end else begin
      add_in_a = square_valid ? square : FP_NEG_ZERO;
      add_in_b = clear_sums ? FP_NEG_ZERO : add_sum;
    end
  end

  qn_fp_mul u_mul (
      .clk        (clk),
      .en         (pipe_advance),
      .in_a       (mul_in_a),
      .in_b       (mul_in_b),
      .out_product(mul_product)
  );

  qn_fp_add u_add (
      .clk    (clk),
      .en     (pipe_advance),
      .in_a   (add_in_a),
      .in_b   (add_in_b),
      .out_sum(add_sum)
  );

endmodule
