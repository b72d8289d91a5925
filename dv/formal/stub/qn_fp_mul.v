// Free-output stand-in for the FP32 multiplier in formal runs
module qn_fp_mul (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] in_a,
    input  wire [31:0] in_b,
    output wire [31:0] out_product
);

  // left undriven, so the solver picks a new value every cycle
  wire [31:0] any_product;

  assign out_product = any_product;

endmodule
