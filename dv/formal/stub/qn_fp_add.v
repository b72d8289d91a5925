// Free-output stand-in for the FP32 adder in formal runs
module qn_fp_add (
    input  wire        clk,
    input  wire        en,
    input  wire [31:0] in_a,
    input  wire [31:0] in_b,
    output wire [31:0] out_sum
);

  // left undriven, so the solver picks a new value every cycle
  wire [31:0] any_sum;

  assign out_sum = any_sum;

endmodule
