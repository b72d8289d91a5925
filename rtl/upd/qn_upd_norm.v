// Gradient norm and clip factor of COMMIT.
// We combine the four pass 1 partial sums, take the reciprocal square root from a seed table and
// three Newton iterations, and form norm = x * r and clip = min(1, c * r). One FP32 adder and one
// FP32 multiplier are shared by a short sequence of dependent operations, each waiting for its
// result, because this runs once per COMMIT.
module qn_upd_norm (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        norm_start,
    input  wire [31:0] norm_partial0,
    input  wire [31:0] norm_partial1,
    input  wire [31:0] norm_partial2,
    input  wire [31:0] norm_partial3,
    input  wire [31:0] norm_clip_threshold,
    output reg         norm_done,
    output reg  [31:0] norm_value,
    output reg  [31:0] norm_clip
);

  `include "qn_params.vh"
  `include "qn_upd_seed_table.vh"

  localparam [31:0] FP_ONE = 32'h3F80_0000;
  localparam [31:0] FP_HALF = 32'h3F00_0000;
  localparam [31:0] FP_THREE_HALVES = 32'h3FC0_0000;
  localparam [31:0] FP_TWO_POW_64 = 32'h5F80_0000;
  localparam [31:0] FP_TWO_POW_32 = 32'h4F80_0000;
  localparam integer NEWTON_STEPS = 3;
  localparam integer LAT_MAX = (QN_FADD_LAT > QN_FMUL_LAT) ? QN_FADD_LAT : QN_FMUL_LAT;
  localparam integer WAIT_W = $clog2(LAT_MAX + 1);
  localparam [31:0] ADD_LAT_U = QN_FADD_LAT;
  localparam [31:0] MUL_LAT_U = QN_FMUL_LAT;
  localparam [WAIT_W-1:0] ADD_WAIT = ADD_LAT_U[WAIT_W-1:0];
  localparam [WAIT_W-1:0] MUL_WAIT = MUL_LAT_U[WAIT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_ONE = 1;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_ADD_LOW = 5'd1;
  localparam [4:0] ST_ADD_HIGH = 5'd2;
  localparam [4:0] ST_ADD_TOTAL = 5'd3;
  localparam [4:0] ST_CHECK = 5'd4;
  localparam [4:0] ST_PRESCALE = 5'd5;
  localparam [4:0] ST_SEED = 5'd6;
  localparam [4:0] ST_HALF = 5'd7;
  localparam [4:0] ST_SQUARE = 5'd8;
  localparam [4:0] ST_TIMES_HALF = 5'd9;
  localparam [4:0] ST_SUBTRACT = 5'd10;
  localparam [4:0] ST_REFINE = 5'd11;
  localparam [4:0] ST_POSTSCALE = 5'd12;
  localparam [4:0] ST_NORM = 5'd13;
  localparam [4:0] ST_RATIO = 5'd14;
  localparam [4:0] ST_CLIP = 5'd15;

  reg  [ 4:0] state;
  reg  [WAIT_W-1:0] wait_count;
  reg         issued;
  reg  [ 1:0] iteration;
  reg         subnormal;

  reg  [31:0] sum_low;
  reg  [31:0] sum_high;
  reg  [31:0] total;
  reg  [31:0] scaled;
  reg  [31:0] half;
  reg  [31:0] estimate;
  reg  [31:0] temp;

  reg  [31:0] add_a;
  reg  [31:0] add_b;
  reg  [31:0] mul_a;
  reg  [31:0] mul_b;
  wire [31:0] add_sum;
  wire [31:0] mul_product;

  wire        op_is_add = (state == ST_ADD_LOW) || (state == ST_ADD_HIGH) ||
                          (state == ST_ADD_TOTAL) || (state == ST_SUBTRACT);
  wire [WAIT_W-1:0] op_latency = op_is_add ? ADD_WAIT : MUL_WAIT;
  wire        op_state = (state != ST_IDLE) && (state != ST_CHECK) && (state != ST_SEED) &&
                         (state != ST_CLIP);
  wire        op_ready = issued && (wait_count == WAIT_ONE);
  wire [31:0] op_result = op_is_add ? add_sum : mul_product;

  // seed of the scaled sum
  wire [ 7:0] scaled_exp = scaled[30:23];
  // seed exponent 126 - floor(E / 2), the parity of E picks the table half
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 8:0] unbiased_exp = {1'b0, scaled_exp} - 9'd127;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 7:0] seed_exp = 8'd126 - unbiased_exp[8:1];
  wire [ 6:0] seed_index = {~scaled_exp[0], scaled[22:17]};
  wire [22:0] seed_mantissa = rsqrt_seed(seed_index);

  // clip compare, q < 1
  wire        ratio_below_one = temp[31] || (temp < FP_ONE);

  // operand select
  always @(*) begin
    add_a = sum_low;
    add_b = sum_high;
    mul_a = estimate;
    mul_b = estimate;
    case (state)
      ST_ADD_LOW: begin
        add_a = norm_partial0;
        add_b = norm_partial1;
      end
      ST_ADD_HIGH: begin
        add_a = norm_partial2;
        add_b = norm_partial3;
      end
      ST_SUBTRACT: begin
        add_a = FP_THREE_HALVES;
        add_b = {~temp[31], temp[30:0]};
      end
      ST_PRESCALE: begin
        mul_a = total;
        mul_b = FP_TWO_POW_64;
      end
      ST_HALF: begin
        mul_a = scaled;
        mul_b = FP_HALF;
      end
      ST_TIMES_HALF: begin
        mul_a = temp;
        mul_b = half;
      end
      ST_REFINE: begin
        mul_a = estimate;
        mul_b = temp;
      end
      ST_POSTSCALE: begin
        mul_a = estimate;
        mul_b = FP_TWO_POW_32;
      end
      ST_NORM: begin
        mul_a = total;
        mul_b = estimate;
      end
      ST_RATIO: begin
        mul_a = norm_clip_threshold;
        mul_b = estimate;
      end
      default: begin
      end
    endcase
  end

  qn_fp_add u_add (
      .clk    (clk),
      .en     (1'b1),
      .in_a   (add_a),
      .in_b   (add_b),
      .out_sum(add_sum)
  );

  qn_fp_mul u_mul (
      .clk        (clk),
      .en         (1'b1),
      .in_a       (mul_a),
      .in_b       (mul_b),
      .out_product(mul_product)
  );

  // operation timing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued     <= 1'b0;
      wait_count <= {WAIT_W{1'b0}};
    end else if (op_state && !issued) begin
      issued     <= 1'b1;
      wait_count <= op_latency;
    end else if (op_ready) begin
      issued     <= 1'b0;
      wait_count <= {WAIT_W{1'b0}};
    end else if (issued) begin
      wait_count <= wait_count - WAIT_ONE;
    end
  end

  // sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      iteration  <= 2'd0;
      subnormal  <= 1'b0;
      norm_done  <= 1'b0;
      norm_value <= 32'd0;
      norm_clip  <= FP_ONE;
      sum_low    <= 32'd0;
      sum_high   <= 32'd0;
      total      <= 32'd0;
      scaled     <= 32'd0;
      half       <= 32'd0;
      estimate   <= 32'd0;
      temp       <= 32'd0;
    end else begin
      norm_done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (norm_start) begin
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
          subnormal <= (total[30:23] == 8'd0);
          scaled    <= total;
          if (total[30:0] == 31'd0) begin
            norm_value <= 32'd0;
            norm_clip  <= FP_ONE;
            norm_done  <= 1'b1;
            state      <= ST_IDLE;
          end else if (total[30:23] == 8'd0) begin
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
          iteration <= 2'd0;
          state     <= ST_HALF;
        end

        ST_HALF: begin
          if (op_ready) begin
            half  <= op_result;
            state <= ST_SQUARE;
          end
        end

        ST_SQUARE: begin
          if (op_ready) begin
            temp  <= op_result;
            state <= ST_TIMES_HALF;
          end
        end

        ST_TIMES_HALF: begin
          if (op_ready) begin
            temp  <= op_result;
            state <= ST_SUBTRACT;
          end
        end

        ST_SUBTRACT: begin
          if (op_ready) begin
            temp  <= op_result;
            state <= ST_REFINE;
          end
        end

        ST_REFINE: begin
          if (op_ready) begin
            estimate  <= op_result;
            iteration <= iteration + 2'd1;
            if (iteration == NEWTON_STEPS[1:0] - 2'd1) begin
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
            temp  <= op_result;
            state <= ST_CLIP;
          end
        end

        ST_CLIP: begin
          norm_clip <= ratio_below_one ? temp : FP_ONE;
          norm_done <= 1'b1;
          state     <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
