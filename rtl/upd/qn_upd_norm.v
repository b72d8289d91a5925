// Gradient norm and clip factor of COMMIT.
// We combine the four pass 1 partial sums, take the reciprocal square root from a seed table and
// three Newton iterations, and form norm = x * r and clip = min(1, c * r). The sequence borrows the
// FP32 adder and multiplier of the walker, which are idle while it runs, and issues one dependent
// operation at a time, each waiting for its result, because this runs once per COMMIT.
module qn_upd_norm (
    clk,
    rst_n,
    start,
    partial_sum0,
    partial_sum1,
    partial_sum2,
    partial_sum3,
    clip_threshold,
    done,
    norm_value,
    clip_factor,
    busy,
    add_in_a,
    add_in_b,
    add_sum,
    mul_in_a,
    mul_in_b,
    mul_product
);

  `include "qn_params.vh"
  `include "qn_upd_seed_table.vh"

  localparam integer STATE_W = 5;
  localparam integer NEWTON_STEPS = 3;
  localparam integer ITERATION_W = 2;
  localparam integer SEED_INDEX_W = 7;
  localparam integer FP_BIAS = 127;
  localparam integer SEED_EXP_BASE = 126;
  localparam integer MANTISSA_W = QN_FP32_EXP_LSB;
  localparam [31:0] FP_BIAS_U = FP_BIAS;
  localparam [31:0] SEED_EXP_U = SEED_EXP_BASE;
  localparam [31:0] NEWTON_LAST_U = NEWTON_STEPS - 1;
  localparam [QN_FP32_EXP_W:0] EXP_BIAS = FP_BIAS_U[QN_FP32_EXP_W:0];
  localparam [QN_FP32_EXP_W-1:0] SEED_EXP = SEED_EXP_U[QN_FP32_EXP_W-1:0];
  localparam [ITERATION_W-1:0] NEWTON_LAST = NEWTON_LAST_U[ITERATION_W-1:0];
  localparam [ITERATION_W-1:0] ITERATION_ONE = 1;

  localparam [QN_FP32_W-1:0] FP_ONE = 32'h3F80_0000;
  localparam [QN_FP32_W-1:0] FP_HALF = 32'h3F00_0000;
  localparam [QN_FP32_W-1:0] FP_THREE_HALVES = 32'h3FC0_0000;
  localparam [QN_FP32_W-1:0] FP_TWO_POW_64 = 32'h5F80_0000;
  localparam [QN_FP32_W-1:0] FP_TWO_POW_32 = 32'h4F80_0000;
  localparam integer LAT_MAX = (QN_FADD_LAT > QN_FMUL_LAT) ? QN_FADD_LAT : QN_FMUL_LAT;
  localparam integer WAIT_COUNT_W = $clog2(LAT_MAX + 1);
  localparam [31:0] ADD_LAT_U = QN_FADD_LAT;
  localparam [31:0] MUL_LAT_U = QN_FMUL_LAT;
  localparam [WAIT_COUNT_W-1:0] ADD_WAIT = ADD_LAT_U[WAIT_COUNT_W-1:0];
  localparam [WAIT_COUNT_W-1:0] MUL_WAIT = MUL_LAT_U[WAIT_COUNT_W-1:0];
  localparam [WAIT_COUNT_W-1:0] WAIT_ONE = 1;

  localparam [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam [STATE_W-1:0] ST_ADD_LOW = 5'd1;
  localparam [STATE_W-1:0] ST_ADD_HIGH = 5'd2;
  localparam [STATE_W-1:0] ST_ADD_TOTAL = 5'd3;
  localparam [STATE_W-1:0] ST_CHECK = 5'd4;
  localparam [STATE_W-1:0] ST_PRESCALE = 5'd5;
  localparam [STATE_W-1:0] ST_SEED = 5'd6;
  localparam [STATE_W-1:0] ST_HALF = 5'd7;
  localparam [STATE_W-1:0] ST_SQUARE = 5'd8;
  localparam [STATE_W-1:0] ST_TIMES_HALF = 5'd9;
  localparam [STATE_W-1:0] ST_SUBTRACT = 5'd10;
  localparam [STATE_W-1:0] ST_REFINE = 5'd11;
  localparam [STATE_W-1:0] ST_POSTSCALE = 5'd12;
  localparam [STATE_W-1:0] ST_NORM = 5'd13;
  localparam [STATE_W-1:0] ST_RATIO = 5'd14;
  localparam [STATE_W-1:0] ST_CLIP = 5'd15;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [QN_FP32_W-1:0] partial_sum0;
  input wire [QN_FP32_W-1:0] partial_sum1;
  input wire [QN_FP32_W-1:0] partial_sum2;
  input wire [QN_FP32_W-1:0] partial_sum3;
  input wire [QN_FP32_W-1:0] clip_threshold;
  output reg done;
  output reg [QN_FP32_W-1:0] norm_value;
  output reg [QN_FP32_W-1:0] clip_factor;

  // borrowed FP32 units
  output wire busy;
  output reg [QN_FP32_W-1:0] add_in_a;
  output reg [QN_FP32_W-1:0] add_in_b;
  input wire [QN_FP32_W-1:0] add_sum;
  output reg [QN_FP32_W-1:0] mul_in_a;
  output reg [QN_FP32_W-1:0] mul_in_b;
  input wire [QN_FP32_W-1:0] mul_product;

  reg [STATE_W-1:0] state;
  reg [WAIT_COUNT_W-1:0] wait_count;
  reg issued;
  reg [ITERATION_W-1:0] iteration;
  reg subnormal;

  reg [QN_FP32_W-1:0] sum_low;
  reg [QN_FP32_W-1:0] sum_high;
  reg [QN_FP32_W-1:0] total;
  reg [QN_FP32_W-1:0] scaled;
  reg [QN_FP32_W-1:0] half_scaled;
  reg [QN_FP32_W-1:0] estimate;
  reg [QN_FP32_W-1:0] interim;

  assign busy = (state != ST_IDLE);

  wire op_is_add = (state == ST_ADD_LOW) || (state == ST_ADD_HIGH) || (state == ST_ADD_TOTAL) ||
      (state == ST_SUBTRACT);
  wire [WAIT_COUNT_W-1:0] op_latency = op_is_add ? ADD_WAIT : MUL_WAIT;
  wire op_state = (state != ST_IDLE) && (state != ST_CHECK) && (state != ST_SEED) &&
      (state != ST_CLIP);
  wire op_ready = issued && (wait_count == WAIT_ONE);
  wire [QN_FP32_W-1:0] op_result = op_is_add ? add_sum : mul_product;

  // seed of the scaled sum
  wire [QN_FP32_EXP_W-1:0] scaled_exp = scaled[QN_FP32_EXP_LSB+:QN_FP32_EXP_W];
  // seed exponent 126 - floor(E / 2), the parity of E picks the table half
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QN_FP32_EXP_W:0] unbiased_exp = {1'b0, scaled_exp} - EXP_BIAS;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QN_FP32_EXP_W-1:0] seed_exp = SEED_EXP - unbiased_exp[QN_FP32_EXP_W:1];
  wire [SEED_INDEX_W-1:0] seed_index = {~scaled_exp[0], scaled[MANTISSA_W-1-:SEED_INDEX_W-1]};
  wire [MANTISSA_W-1:0] seed_mantissa = rsqrt_seed(seed_index);
  wire total_exp_zero = (total[QN_FP32_EXP_LSB+:QN_FP32_EXP_W] == {QN_FP32_EXP_W{1'b0}});
  wire total_zero = (total[QN_FP32_W-2:0] == {(QN_FP32_W - 1) {1'b0}});

  // clip compare, q < 1
  wire ratio_below_one = interim[QN_FP32_W-1] || (interim < FP_ONE);

  // operand select
  always @(*) begin
    add_in_a = sum_low;
    add_in_b = sum_high;
    mul_in_a = estimate;
    mul_in_b = estimate;
    case (state)
      ST_ADD_LOW: begin
        add_in_a = partial_sum0;
        add_in_b = partial_sum1;
      end
      ST_ADD_HIGH: begin
        add_in_a = partial_sum2;
        add_in_b = partial_sum3;
      end
      ST_SUBTRACT: begin
        add_in_a = FP_THREE_HALVES;
        add_in_b = {~interim[QN_FP32_W-1], interim[QN_FP32_W-2:0]};
      end
      ST_PRESCALE: begin
        mul_in_a = total;
        mul_in_b = FP_TWO_POW_64;
      end
      ST_HALF: begin
        mul_in_a = scaled;
        mul_in_b = FP_HALF;
      end
      ST_TIMES_HALF: begin
        mul_in_a = interim;
        mul_in_b = half_scaled;
      end
      ST_REFINE: begin
        mul_in_a = estimate;
        mul_in_b = interim;
      end
      ST_POSTSCALE: begin
        mul_in_a = estimate;
        mul_in_b = FP_TWO_POW_32;
      end
      ST_NORM: begin
        mul_in_a = total;
        mul_in_b = estimate;
      end
      ST_RATIO: begin
        mul_in_a = clip_threshold;
        mul_in_b = estimate;
      end
      default: begin
      end
    endcase
  end

  // operation timing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued     <= 1'b0;
      wait_count <= {WAIT_COUNT_W{1'b0}};
    end else if (op_state && !issued) begin
      issued     <= 1'b1;
      wait_count <= op_latency;
    end else if (op_ready) begin
      issued     <= 1'b0;
      wait_count <= {WAIT_COUNT_W{1'b0}};
    end else if (issued) begin
      wait_count <= wait_count - WAIT_ONE;
    end
  end

  // sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      iteration   <= {ITERATION_W{1'b0}};
      subnormal   <= 1'b0;
      done        <= 1'b0;
      norm_value  <= {QN_FP32_W{1'b0}};
      clip_factor <= FP_ONE;
      sum_low     <= {QN_FP32_W{1'b0}};
      sum_high    <= {QN_FP32_W{1'b0}};
      total       <= {QN_FP32_W{1'b0}};
      scaled      <= {QN_FP32_W{1'b0}};
      half_scaled <= {QN_FP32_W{1'b0}};
      estimate    <= {QN_FP32_W{1'b0}};
      interim     <= {QN_FP32_W{1'b0}};
    end else begin
      done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_ADD_LOW;
          end
        end

        ST_ADD_LOW: begin
          if (op_ready) begin
            sum_low <= op_result;
            state   <= ST_ADD_HIGH;
          end
        end

        ST_ADD_HIGH: begin
          if (op_ready) begin
            sum_high <= op_result;
            state    <= ST_ADD_TOTAL;
          end
        end

        ST_ADD_TOTAL: begin
          if (op_ready) begin
            total <= op_result;
            state <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          subnormal <= total_exp_zero;
          scaled    <= total;
          if (total_zero) begin
            norm_value  <= {QN_FP32_W{1'b0}};
            clip_factor <= FP_ONE;
            done        <= 1'b1;
            state       <= ST_IDLE;
          end else if (total_exp_zero) begin
            state <= ST_PRESCALE;
          end else begin
            state <= ST_SEED;
          end
        end

        ST_PRESCALE: begin
          if (op_ready) begin
            scaled <= op_result;
            state  <= ST_SEED;
          end
        end

        ST_SEED: begin
          estimate  <= {1'b0, seed_exp, seed_mantissa};
          iteration <= {ITERATION_W{1'b0}};
          state     <= ST_HALF;
        end

        ST_HALF: begin
          if (op_ready) begin
            half_scaled <= op_result;
            state <= ST_SQUARE;
          end
        end

        ST_SQUARE: begin
          if (op_ready) begin
            interim <= op_result;
            state   <= ST_TIMES_HALF;
          end
        end

        ST_TIMES_HALF: begin
          if (op_ready) begin
            interim <= op_result;
            state   <= ST_SUBTRACT;
          end
        end

        ST_SUBTRACT: begin
          if (op_ready) begin
            interim <= op_result;
            state   <= ST_REFINE;
          end
        end

        ST_REFINE: begin
          if (op_ready) begin
            estimate  <= op_result;
            iteration <= iteration + ITERATION_ONE;
            if (iteration == NEWTON_LAST) begin
              state <= subnormal ? ST_POSTSCALE : ST_NORM;
            end else begin
              state <= ST_SQUARE;
            end
          end
        end

        ST_POSTSCALE: begin
          if (op_ready) begin
            estimate <= op_result;
            state    <= ST_NORM;
          end
        end

        ST_NORM: begin
          if (op_ready) begin
            norm_value <= op_result;
            state      <= ST_RATIO;
          end
        end

        ST_RATIO: begin
          if (op_ready) begin
            interim <= op_result;
            state   <= ST_CLIP;
          end
        end

        ST_CLIP: begin
          clip_factor <= ratio_below_one ? interim : FP_ONE;
          done        <= 1'b1;
          state       <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
