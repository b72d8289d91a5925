// One FP32 lane of the vector unit: an adder followed by two multipliers. Every element-wise
// operation runs through the whole chain, with identity operands (x + -0 = x, x * 1 = x, both
// exact in IEEE 754) where a step has nothing to do, so all operations have the same latency and
// pass-through values still come out as canonical NaN. Pooling and the sigmoid enter the chain
// later through the front operands, and SIGMOID_BWD brings its own multiplier operands. For
// BIAS_GRAD the adder accumulates into one of four partial sums per lane instead.
module qn_vec_lane (
    clk,
    rst_n,
    in_a,
    in_b,
    op_sum,
    op_diff,
    op_relu,
    op_relu_bwd,
    op_acc,
    in_quad,
    in_chan_first,
    in_chan_last,
    in_front,
    front_x,
    front_y,
    front_own,
    front_mul1,
    front_mul2,
    mul1_operand,
    mul2_operand,
    out_result,
    out_sums
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FP32_W = QN_FP32_W;
  localparam integer EXP_LSB = QN_FP32_EXP_LSB;
  localparam integer SIGN = FP32_W - 1;
  localparam integer QUADS = 4;
  localparam integer QUAD_W = $clog2(QUADS);
  localparam [FP32_W-1:0] POS_ZERO = 32'h0000_0000;
  localparam [FP32_W-1:0] NEG_ZERO = 32'h8000_0000;
  localparam [QN_FP32_EXP_W-1:0] EXP_ONES = {QN_FP32_EXP_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [FP32_W-1:0] in_a;
  input wire [FP32_W-1:0] in_b;
  input wire op_sum;
  input wire op_diff;
  input wire op_relu;
  input wire op_relu_bwd;
  input wire op_acc;
  input wire [QUAD_W-1:0] in_quad;
  input wire in_chan_first;
  input wire in_chan_last;
  input wire in_front;
  input wire [FP32_W-1:0] front_x;
  input wire [FP32_W-1:0] front_y;
  input wire front_own;
  input wire [FP32_W-1:0] front_mul1;
  input wire [FP32_W-1:0] front_mul2;
  input wire [FP32_W-1:0] mul1_operand;
  input wire [FP32_W-1:0] mul2_operand;
  output wire [FP32_W-1:0] out_result;
  output reg [QUADS*FP32_W-1:0] out_sums;

  // Operand preparation
  wire a_nan = (in_a[EXP_LSB+:QN_FP32_EXP_W] == EXP_ONES) && (in_a[EXP_LSB-1:0] != {EXP_LSB{1'b0}});
  wire b_nan = (in_b[EXP_LSB+:QN_FP32_EXP_W] == EXP_ONES) && (in_b[EXP_LSB-1:0] != {EXP_LSB{1'b0}});
  wire a_pos = !in_a[SIGN] && (in_a[SIGN-1:0] != {SIGN{1'b0}}) && !a_nan;
  wire b_pos = !in_b[SIGN] && (in_b[SIGN-1:0] != {SIGN{1'b0}}) && !b_nan;
  wire zero_out = (op_relu && !a_pos && !a_nan) || (op_relu_bwd && !b_pos);

  reg [FP32_W-1:0] x_s0;
  reg [FP32_W-1:0] y_s0;
  reg acc_s0;
  reg [QUAD_W-1:0] quad_s0;
  reg first_s0;
  reg last_s0;

  always @(posedge clk) begin
    if (in_front) x_s0 <= front_x;
    else x_s0 <= zero_out ? POS_ZERO : in_a;
    if (in_front) y_s0 <= front_y;
    else if (op_acc) y_s0 <= in_a;
    else if (op_sum) y_s0 <= in_b;
    else if (op_diff) y_s0 <= {~in_b[SIGN], in_b[SIGN-1:0]};
    else y_s0 <= NEG_ZERO;
    quad_s0 <= in_quad;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_s0   <= 1'b0;
      first_s0 <= 1'b0;
      last_s0  <= 1'b0;
    end else begin
      acc_s0   <= op_acc;
      first_s0 <= in_chan_first;
      last_s0  <= in_chan_last;
    end
  end

  // Partial sums
  reg [FP32_W-1:0] acc_file[0:QUADS-1];
  reg [QUADS-1:0] touched;
  reg [QUADS-1:0] touched_done;
  reg [QN_FADD_LAT-1:0] return_acc;
  reg [QUAD_W*QN_FADD_LAT-1:0] return_quad;
  wire [FP32_W-1:0] sum_out;

  wire [QUAD_W-1:0] back_quad = return_quad[QUAD_W*QN_FADD_LAT-1-:QUAD_W];
  wire back_acc = return_acc[QN_FADD_LAT-1];
  wire [QUADS-1:0] touched_eff = first_s0 ? {QUADS{1'b0}} : touched;
  wire [QUADS-1:0] touched_new = touched_eff | ({{(QUADS - 1) {1'b0}}, acc_s0} << quad_s0);

  // The partial sum being added can still be in the adder's last stage, so take it from there.
  wire [FP32_W-1:0] acc_prev = (back_acc && (back_quad == quad_s0)) ? sum_out : acc_file[quad_s0];
  // An empty partial sum reads as -0 because adding -0 returns the other operand exactly.
  wire [FP32_W-1:0] acc_operand = touched_eff[quad_s0] ? acc_prev : NEG_ZERO;
  wire [FP32_W-1:0] add_a = acc_s0 ? acc_operand : x_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched <= {QUADS{1'b0}};
      touched_done <= {QUADS{1'b0}};
      return_acc <= {QN_FADD_LAT{1'b0}};
    end else begin
      touched <= touched_new;
      if (last_s0) touched_done <= touched_new;
      return_acc <= {return_acc[QN_FADD_LAT-2:0], acc_s0};
    end
  end

  always @(posedge clk) begin
    return_quad <= {return_quad[QUAD_W*(QN_FADD_LAT-1)-1:0], quad_s0};
    if (back_acc) acc_file[back_quad] <= sum_out;
  end

  integer quad;
  always @(*) begin
    for (quad = 0; quad < QUADS; quad = quad + 1)
    out_sums[quad*FP32_W+:FP32_W] = touched_done[quad] ? acc_file[quad] : NEG_ZERO;
  end

  // Own multiplier operands
  localparam integer MUL1_AT = 1 + QN_FADD_LAT;
  localparam integer MUL2_AT = MUL1_AT + QN_FMUL_LAT;

  reg [MUL2_AT:1] own_pipe;
  reg [FP32_W-1:0] own_mul1[1:MUL1_AT];
  reg [FP32_W-1:0] own_mul2[1:MUL2_AT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_pipe <= {MUL2_AT{1'b0}};
    else own_pipe <= {own_pipe[MUL2_AT-1:1], in_front && front_own};
  end

  integer stage;
  always @(posedge clk) begin
    own_mul1[1] <= front_mul1;
    own_mul2[1] <= front_mul2;
    for (stage = 2; stage <= MUL1_AT; stage = stage + 1) own_mul1[stage] <= own_mul1[stage-1];
    for (stage = 2; stage <= MUL2_AT; stage = stage + 1) own_mul2[stage] <= own_mul2[stage-1];
  end

  wire [FP32_W-1:0] mul1_in = own_pipe[MUL1_AT] ? own_mul1[MUL1_AT] : mul1_operand;
  wire [FP32_W-1:0] mul2_in = own_pipe[MUL2_AT] ? own_mul2[MUL2_AT] : mul2_operand;

  // Arithmetic chain
  wire [FP32_W-1:0] product;

  qn_fp_add u_add (
      .clk    (clk),
      .en     (1'b1),
      .in_a   (add_a),
      .in_b   (y_s0),
      .out_sum(sum_out)
  );

  qn_fp_mul u_mul_first (
      .clk        (clk),
      .en         (1'b1),
      .in_a       (sum_out),
      .in_b       (mul1_in),
      .out_product(product)
  );

  qn_fp_mul u_mul_second (
      .clk        (clk),
      .en         (1'b1),
      .in_a       (product),
      .in_b       (mul2_in),
      .out_product(out_result)
  );

endmodule
