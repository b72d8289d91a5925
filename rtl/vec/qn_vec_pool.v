// One lane of 2x2 pooling. A pooling group gives each lane the top pair of its window in the first
// cycle and the bottom pair in the second, and one pre-adder forms the pair sums for AVGPOOL or
// passes the pair maximum for MAXPOOL (as max + -0, which also makes a NaN canonical). When the
// bottom result comes out, the lane chain gets the two sums to add, or the larger of the two
// maxima with its window index.
module qn_vec_pool (
    clk,
    in_max,
    in_first,
    in_second,
    out_max,
    out_x,
    out_y,
    out_index
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FP32_W = QN_FP32_W;
  localparam integer EXP_LSB = QN_FP32_EXP_LSB;
  localparam integer SIGN = FP32_W - 1;
  localparam [FP32_W-1:0] NEG_ZERO = 32'h8000_0000;
  localparam [QN_FP32_EXP_W-1:0] EXP_ONES = {QN_FP32_EXP_W{1'b1}};
  localparam integer INDEX_W = 2;

  input wire clk;
  input wire in_max;
  input wire [FP32_W-1:0] in_first;
  input wire [FP32_W-1:0] in_second;
  input wire out_max;
  output wire [FP32_W-1:0] out_x;
  output wire [FP32_W-1:0] out_y;
  output wire [INDEX_W-1:0] out_index;

  function is_nan;
    input [SIGN-1:0] magnitude;
    begin
      is_nan = (magnitude[EXP_LSB+:QN_FP32_EXP_W] == EXP_ONES) &&
          (magnitude[EXP_LSB-1:0] != {EXP_LSB{1'b0}});
    end
  endfunction

  // Later element wins only when strictly greater, or a NaN against a number. Both zeros compare
  // equal, so the order key alone is not enough.
  function later_wins;
    input [FP32_W-1:0] earlier;
    input [FP32_W-1:0] later;
    reg [FP32_W-1:0] key_earlier;
    reg [FP32_W-1:0] key_later;
    reg both_zero;
    begin
      key_earlier = earlier[SIGN] ? ~earlier : {1'b1, earlier[SIGN-1:0]};
      key_later   = later[SIGN] ? ~later : {1'b1, later[SIGN-1:0]};
      both_zero   = (earlier[SIGN-1:0] == {SIGN{1'b0}}) && (later[SIGN-1:0] == {SIGN{1'b0}});
      if (is_nan(earlier[SIGN-1:0])) later_wins = 1'b0;
      else if (is_nan(later[SIGN-1:0])) later_wins = 1'b1;
      else later_wins = !both_zero && (key_later > key_earlier);
    end
  endfunction

  // Pair step
  wire pair_second = later_wins(in_first, in_second);

  reg [FP32_W-1:0] pre_a_s0;
  reg [FP32_W-1:0] pre_b_s0;
  reg [QN_FADD_LAT+1:0] pick_pipe;

  always @(posedge clk) begin
    pre_a_s0  <= (in_max && pair_second) ? in_second : in_first;
    pre_b_s0  <= in_max ? NEG_ZERO : in_second;
    pick_pipe <= {pick_pipe[QN_FADD_LAT:0], pair_second};
  end

  wire [FP32_W-1:0] pre_sum;

  qn_fp_add u_add (
      .clk    (clk),
      .en     (1'b1),
      .in_a   (pre_a_s0),
      .in_b   (pre_b_s0),
      .out_sum(pre_sum)
  );

  // Window step, top result held one cycle
  reg [FP32_W-1:0] top_sum;

  always @(posedge clk) top_sum <= pre_sum;

  wire top_pick = pick_pipe[QN_FADD_LAT+1];
  wire bottom_pick = pick_pipe[QN_FADD_LAT];
  wire bottom_wins = later_wins(top_sum, pre_sum);

  assign out_x = !out_max ? top_sum : (bottom_wins ? pre_sum : top_sum);
  assign out_y = !out_max ? pre_sum : NEG_ZERO;
  assign out_index = bottom_wins ? {1'b1, bottom_pick} : {1'b0, top_pick};

endmodule
