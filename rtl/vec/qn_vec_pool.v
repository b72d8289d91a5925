// One lane of 2x2 pooling. A pooling group gives each lane the top pair of its window in the first
// cycle and the bottom pair in the second, and one pre-adder forms the pair sums for AVGPOOL or
// passes the pair maximum for MAXPOOL (as max + -0, which also makes a NaN canonical). When the
// bottom result comes out, the lane chain gets the two sums to add, or the larger of the two
// maxima with its window index.
module qn_vec_pool (
    input  wire        clk,
    input  wire        in_max,
    input  wire [31:0] in_first,
    input  wire [31:0] in_second,
    input  wire        out_max,
    output wire [31:0] out_x,
    output wire [31:0] out_y,
    output wire [ 1:0] out_index
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [31:0] NEG_ZERO = 32'h8000_0000;
  localparam [7:0] EXP_ONES = 8'hFF;

  function is_nan;
    input [30:0] magnitude;
    begin
      is_nan = (magnitude[30:23] == EXP_ONES) && (magnitude[22:0] != 23'd0);
    end
  endfunction

  // Later element wins only when strictly greater, or a NaN against a number. Both zeros compare
  // equal, so the order key alone is not enough.
  function later_wins;
    input [31:0] earlier;
    input [31:0] later;
    reg [31:0] key_earlier;
    reg [31:0] key_later;
    reg both_zero;
    begin
      key_earlier = earlier[31] ? ~earlier : {1'b1, earlier[30:0]};
      key_later   = later[31] ? ~later : {1'b1, later[30:0]};
      both_zero   = (earlier[30:0] == 31'd0) && (later[30:0] == 31'd0);
      if (is_nan(earlier[30:0])) later_wins = 1'b0;
      else if (is_nan(later[30:0])) later_wins = 1'b1;
      else later_wins = !both_zero && (key_later > key_earlier);
    end
  endfunction

  // Pair step
  wire pair_second = later_wins(in_first, in_second);

  reg [31:0] pre_a_s0;
  reg [31:0] pre_b_s0;
  reg [QN_FADD_LAT+1:0] pick_pipe;

  always @(posedge clk) begin
    pre_a_s0  <= (in_max && pair_second) ? in_second : in_first;
    pre_b_s0  <= in_max ? NEG_ZERO : in_second;
    pick_pipe <= {pick_pipe[QN_FADD_LAT:0], pair_second};
  end

  wire [31:0] pre_sum;

  qn_fp_add u_add (
      .clk    (clk),
      .en     (1'b1),
      .in_a   (pre_a_s0),
      .in_b   (pre_b_s0),
      .out_sum(pre_sum)
  );

  // Window step, top result held one cycle
  reg [31:0] top_sum;

  always @(posedge clk) top_sum <= pre_sum;

  wire top_pick = pick_pipe[QN_FADD_LAT+1];
  wire bottom_pick = pick_pipe[QN_FADD_LAT];
  wire bottom_wins = later_wins(top_sum, pre_sum);

  assign out_x = !out_max ? top_sum : (bottom_wins ? pre_sum : top_sum);
  assign out_y = !out_max ? pre_sum : NEG_ZERO;
  assign out_index = bottom_wins ? {1'b1, bottom_pick} : {1'b0, top_pick};

endmodule
