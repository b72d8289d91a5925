// One lane of the sigmoid. The polynomial of the segment of |x| is evaluated in Horner form by one
// multiplier and one adder in a loop of QN_FMUL_LAT + QN_FADD_LAT cycles, so an element takes six
// trips: five Horner steps and a last one that forms 1 - p for negative x (as -p + 1) or passes p.
// Each loop slot keeps its argument and the A operand of SIGMOID_BWD in a ring that turns with the
// loop. qn_vec decides which slots are in use and tells every lane the trip of the slot at the
// multiplier input.
module qn_vec_sigmoid (
    clk,
    in_x,
    in_factor,
    loop_enter,
    loop_trip,
    out_s,
    out_factor
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "qn_sigmoid_table.vh"

  localparam integer LOOP = QN_FMUL_LAT + QN_FADD_LAT;
  localparam integer FP32_W = QN_FP32_W;
  localparam integer EXP_W = QN_FP32_EXP_W;
  localparam integer EXP_LSB = QN_FP32_EXP_LSB;
  localparam integer SIGN = FP32_W - 1;
  localparam integer SEGMENT_W = 5;
  localparam integer LEAD_W = SEGMENT_W - 1;
  localparam integer TRIP_W = 3;
  localparam integer SLOT_W = FP32_W + FP32_W + SEGMENT_W + 1 + 1;
  localparam integer SLOT_SEGMENT = 2;
  localparam integer SLOT_NEG = 1;
  localparam integer SLOT_SAT = 0;
  localparam [TRIP_W-1:0] TRIP_REFLECT = 5;
  localparam [TRIP_W-1:0] TOP_POWER = 5;
  localparam [TRIP_W-1:0] POWER_ONE = 1;
  localparam [EXP_W-1:0] EXP_HALF = 126;
  localparam [EXP_W-1:0] EXP_SIXTEEN = 131;
  localparam [EXP_W-1:0] EXP_ONE = 1;
  localparam [EXP_W-1:0] EXP_ONES = {EXP_W{1'b1}};
  localparam [FP32_W-1:0] FP32_ONE = 32'h3F80_0000;
  localparam [FP32_W-1:0] FP32_MINUS_ONE = 32'hBF80_0000;
  localparam [FP32_W-1:0] POS_ZERO = 32'h0000_0000;
  localparam [FP32_W-1:0] NEG_ZERO = 32'h8000_0000;

  input wire clk;
  input wire [FP32_W-1:0] in_x;
  input wire [FP32_W-1:0] in_factor;
  input wire loop_enter;
  input wire [TRIP_W-1:0] loop_trip;
  output wire [FP32_W-1:0] out_s;
  output wire [FP32_W-1:0] out_factor;

  // Coefficient columns. We look each power up in a table of its own, because Yosys infers a ROM
  // from a constant table and a ROM of the whole row would be over the flow's memory limit.
  localparam integer SEGMENTS = 1 << SEGMENT_W;
  localparam integer POWERS = 6;

  wire [SEGMENTS*FP32_W-1:0] coeff_column[0:POWERS-1];

  genvar gp;
  genvar gs;
  generate
    for (gp = 0; gp < POWERS; gp = gp + 1) begin : g_power
      for (gs = 0; gs < SEGMENTS; gs = gs + 1) begin : g_segment
        localparam [SEGMENT_W-1:0] SEGMENT = gs;
        localparam [TRIP_W-1:0] POWER = gp;
        assign coeff_column[gp][gs*FP32_W+:FP32_W] = sigmoid_coeff(SEGMENT, POWER);
      end
    end
  endgenerate

  function [FP32_W-1:0] coeff;
    input [SEGMENT_W-1:0] segment;
    input [TRIP_W-1:0] power;
    integer column;
    begin
      coeff = {FP32_W{1'b0}};
      for (column = 0; column < POWERS; column = column + 1)
      if (power == column[TRIP_W-1:0]) coeff = coeff_column[column][segment*FP32_W+:FP32_W];
    end
  endfunction

  // Argument
  reg [FP32_W-1:0] x_e0;
  reg [FP32_W-1:0] factor_e0;

  always @(posedge clk) begin
    x_e0 <= in_x;
    factor_e0 <= in_factor;
  end

  wire [EXP_W-1:0] x_exp = x_e0[EXP_LSB+:EXP_W];
  wire x_nan = (x_exp == EXP_ONES) && (x_e0[EXP_LSB-1:0] != {EXP_LSB{1'b0}});
  wire x_sat = !x_nan && (x_exp >= EXP_SIXTEEN);
  wire x_neg = x_e0[SIGN] && (x_e0[SIGN-1:0] != {SIGN{1'b0}});
  wire [SEGMENT_W-1:0] x_lead = {1'b1, x_e0[EXP_LSB-1-:LEAD_W]};
  // floor(2|x|) from the top mantissa bits, 0 below 0.5
  wire [SEGMENT_W-1:0] x_segment = (x_exp < EXP_HALF) ? {SEGMENT_W{1'b0}} :
      x_lead >> (EXP_SIXTEEN - EXP_ONE - x_exp);

  reg [FP32_W-1:0] abs_e1;
  reg [FP32_W-1:0] factor_e1;
  reg [FP32_W-1:0] top_e1;
  reg [SEGMENT_W-1:0] segment_e1;
  reg neg_e1;
  reg sat_e1;

  always @(posedge clk) begin
    abs_e1 <= {1'b0, x_e0[SIGN-1:0]};
    factor_e1 <= factor_e0;
    top_e1 <= coeff_column[TOP_POWER][x_segment*FP32_W+:FP32_W];
    segment_e1 <= x_segment;
    neg_e1 <= x_neg;
    sat_e1 <= x_sat;
  end

  // Slot ring
  reg [SLOT_W-1:0] ring[0:LOOP-1];

  wire [SLOT_W-1:0] slot_in = {abs_e1, factor_e1, segment_e1, neg_e1, sat_e1};
  wire [FP32_W-1:0] head_abs = ring[0][SLOT_W-1-:FP32_W];
  wire [FP32_W-1:0] head_factor = ring[0][SLOT_W-1-FP32_W-:FP32_W];
  wire [SEGMENT_W-1:0] head_segment = ring[0][SLOT_SEGMENT+:SEGMENT_W];
  wire head_neg = ring[0][SLOT_NEG];
  wire head_sat = ring[0][SLOT_SAT];

  integer slot;
  always @(posedge clk) begin
    for (slot = 0; slot < LOOP - 1; slot = slot + 1) ring[slot] <= ring[slot+1];
    ring[LOOP-1] <= loop_enter ? slot_in : ring[0];
  end

  // Multiplier input
  wire [FP32_W-1:0] sum_out;
  wire [FP32_W-1:0] product;
  wire [SEGMENT_W-1:0] trip_segment = loop_enter ? segment_e1 : head_segment;
  wire trip_neg = loop_enter ? neg_e1 : head_neg;
  wire [FP32_W-1:0] reflect = head_neg ? FP32_MINUS_ONE : FP32_ONE;
  wire [FP32_W-1:0] mul_a = loop_enter ? top_e1 : sum_out;
  wire [FP32_W-1:0] mul_b = loop_enter ? abs_e1 :
      ((loop_trip == TRIP_REFLECT) ? reflect : head_abs);

  qn_fp_mul u_mul (
      .clk        (clk),
      .en         (1'b1),
      .in_a       (mul_a),
      .in_b       (mul_b),
      .out_product(product)
  );

  // Addend, looked up while the product forms
  localparam integer LOOKUP_W = SEGMENT_W + TRIP_W + 1;
  localparam integer LOOKUP_AT = QN_FMUL_LAT - 1;

  reg [LOOKUP_W-1:0] lookup[1:LOOKUP_AT];
  reg [FP32_W-1:0] addend;

  wire [SEGMENT_W-1:0] lookup_segment = lookup[LOOKUP_AT][LOOKUP_W-1-:SEGMENT_W];
  wire [TRIP_W-1:0] lookup_trip = lookup[LOOKUP_AT][1+:TRIP_W];
  wire lookup_neg = lookup[LOOKUP_AT][0];

  integer stage;
  always @(posedge clk) begin
    lookup[1] <= {trip_segment, loop_trip, trip_neg};
    for (stage = 2; stage <= LOOKUP_AT; stage = stage + 1) lookup[stage] <= lookup[stage-1];
    if (lookup_trip == TRIP_REFLECT) addend <= lookup_neg ? FP32_ONE : NEG_ZERO;
    else addend <= coeff(lookup_segment, TOP_POWER - POWER_ONE - lookup_trip);
  end

  qn_fp_add u_add (
      .clk    (clk),
      .en     (1'b1),
      .in_a   (product),
      .in_b   (addend),
      .out_sum(sum_out)
  );

  // Saturation replaces the loop result for |x| >= 16
  assign out_s = head_sat ? (head_neg ? POS_ZERO : FP32_ONE) : sum_out;
  assign out_factor = head_factor;

endmodule
