// One lane of the sigmoid. The polynomial of the segment of |x| is evaluated in Horner form by one
// multiplier and one adder in a loop of QN_FMUL_LAT + QN_FADD_LAT cycles, so an element takes six
// trips: five Horner steps and a last one that forms 1 - p for negative x (as -p + 1) or passes p.
// Each loop slot keeps its argument and the A operand of SIGMOID_BWD in a ring that turns with the
// loop. qn_vec decides which slots are in use and tells every lane the trip of the slot at the
// multiplier input.
module qn_vec_sigmoid (
    input  wire        clk,
    input  wire [31:0] in_x,
    input  wire [31:0] in_factor,
    input  wire        loop_enter,
    input  wire [ 2:0] loop_trip,
    output wire [31:0] out_s,
    output wire [31:0] out_factor
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "qn_sigmoid_table.vh"

  localparam integer LOOP = QN_FMUL_LAT + QN_FADD_LAT;
  localparam integer SLOT_W = 32 + 32 + 5 + 1 + 1;
  localparam [2:0] TRIP_REFLECT = 3'd5;
  localparam [2:0] TOP_POWER = 3'd5;
  localparam [7:0] EXP_HALF = 8'd126;
  localparam [7:0] EXP_SIXTEEN = 8'd131;
  localparam [7:0] EXP_ONES = 8'hFF;
  localparam [31:0] FP32_ONE = 32'h3F80_0000;
  localparam [31:0] FP32_MINUS_ONE = 32'hBF80_0000;
  localparam [31:0] NEG_ZERO = 32'h8000_0000;

  // Argument
  reg [31:0] x_e0;
  reg [31:0] factor_e0;

  always @(posedge clk) begin
    x_e0 <= in_x;
    factor_e0 <= in_factor;
  end

  wire [7:0] x_exp = x_e0[30:23];
  wire x_nan = (x_exp == EXP_ONES) && (x_e0[22:0] != 23'd0);
  wire x_sat = !x_nan && (x_exp >= EXP_SIXTEEN);
  wire x_neg = x_e0[31] && (x_e0[30:0] != 31'd0);
  wire [4:0] x_lead = {1'b1, x_e0[22:19]};
  // floor(2|x|) from the top mantissa bits, 0 below 0.5
  wire [4:0] x_segment = (x_exp < EXP_HALF) ? 5'd0 : x_lead >> (EXP_SIXTEEN - 8'd1 - x_exp);

  reg [31:0] abs_e1;
  reg [31:0] factor_e1;
  reg [31:0] top_e1;
  reg [4:0] segment_e1;
  reg neg_e1;
  reg sat_e1;

  always @(posedge clk) begin
    abs_e1 <= {1'b0, x_e0[30:0]};
    factor_e1 <= factor_e0;
    top_e1 <= sigmoid_coeff(x_segment, TOP_POWER);
    segment_e1 <= x_segment;
    neg_e1 <= x_neg;
    sat_e1 <= x_sat;
  end

  // Slot ring
  reg [SLOT_W-1:0] ring[0:LOOP-1];

  wire [SLOT_W-1:0] slot_in = {abs_e1, factor_e1, segment_e1, neg_e1, sat_e1};
  wire [31:0] head_abs = ring[0][SLOT_W-1-:32];
  wire [31:0] head_factor = ring[0][SLOT_W-33-:32];
  wire [4:0] head_segment = ring[0][6:2];
  wire head_neg = ring[0][1];
  wire head_sat = ring[0][0];

  integer slot;
  always @(posedge clk) begin
    for (slot = 0; slot < LOOP - 1; slot = slot + 1) ring[slot] <= ring[slot+1];
    ring[LOOP-1] <= loop_enter ? slot_in : ring[0];
  end

  // Multiplier input
  wire [31:0] sum_out;
  wire [31:0] product;
  wire [4:0] trip_segment = loop_enter ? segment_e1 : head_segment;
  wire trip_neg = loop_enter ? neg_e1 : head_neg;
  wire [31:0] reflect = head_neg ? FP32_MINUS_ONE : FP32_ONE;
  wire [31:0] mul_a = loop_enter ? top_e1 : sum_out;
  wire [31:0] mul_b = loop_enter ? abs_e1 : ((loop_trip == TRIP_REFLECT) ? reflect : head_abs);

  qn_fp_mul u_mul (
      .clk        (clk),
      .en         (1'b1),
      .in_a       (mul_a),
      .in_b       (mul_b),
      .out_product(product)
  );

  // Addend, looked up while the product forms
  localparam integer LOOKUP_W = 5 + 3 + 1;
  localparam integer LOOKUP_AT = QN_FMUL_LAT - 1;

  reg [LOOKUP_W-1:0] lookup[1:LOOKUP_AT];
  reg [31:0] addend;

  wire [4:0] lookup_segment = lookup[LOOKUP_AT][LOOKUP_W-1-:5];
  wire [2:0] lookup_trip = lookup[LOOKUP_AT][3:1];
  wire lookup_neg = lookup[LOOKUP_AT][0];

  integer stage;
  always @(posedge clk) begin
    lookup[1] <= {trip_segment, loop_trip, trip_neg};
    for (stage = 2; stage <= LOOKUP_AT; stage = stage + 1) lookup[stage] <= lookup[stage-1];
    if (lookup_trip == TRIP_REFLECT) addend <= lookup_neg ? FP32_ONE : NEG_ZERO;
    else addend <= sigmoid_coeff(lookup_segment, TOP_POWER - 3'd1 - lookup_trip);
  end

  qn_fp_add u_add (
      .clk    (clk),
      .en     (1'b1),
      .in_a   (product),
      .in_b   (addend),
      .out_sum(sum_out)
  );

  // Saturation replaces the loop result for |x| >= 16
  assign out_s = head_sat ? (head_neg ? 32'd0 : FP32_ONE) : sum_out;
  assign out_factor = head_factor;

endmodule
