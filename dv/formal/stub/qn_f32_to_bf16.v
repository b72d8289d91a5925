// Free-output stand-in for the BF16 rounding in formal runs
module qn_f32_to_bf16 (
    input  wire [31:0] in_value,
    output wire [15:0] out_value
);

  // left undriven, so the solver picks a new value every cycle
  wire [15:0] any_value;

  assign out_value = any_value;

endmodule
