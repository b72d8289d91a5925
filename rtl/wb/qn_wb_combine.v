// Two levels of FP32 adders that every drained vector passes through. In a combine group the
// first level adds the phase pairs (a3 + a2) and (a1 + a0) and the second level adds the two sums,
// giving one vector per row. Outside a combine group both levels add -0 to every value, which
// leaves it unchanged, so every group sees the same latency and the output keeps input order.
module qn_wb_combine #(
    parameter integer N      = 16,
    parameter integer META_W = 8
) (
    clk,
    rst_n,
    en,
    in_valid,
    in_combine,
    in_phase,
    in_data,
    in_full,
    in_meta,
    out_valid,
    out_data,
    out_full,
    out_meta
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VALUE_W = 32;
  localparam integer VECTOR_W = N * VALUE_W;
  localparam integer PHASE_W = $clog2(QN_PHASES);
  localparam [VALUE_W-1:0] MINUS_ZERO = {1'b1, {(VALUE_W - 1) {1'b0}}};
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] KIND_PASS = 2'd0;
  localparam [KIND_W-1:0] KIND_UPPER = 2'd1;
  localparam [KIND_W-1:0] KIND_LOWER = 2'd2;
  localparam integer FIRST_TRACK_W = 1 + KIND_W + N + META_W;
  localparam integer SECOND_TRACK_W = 1 + N + META_W;

  input wire clk;
  input wire rst_n;
  input wire en;
  input wire in_valid;
  input wire in_combine;
  input wire [PHASE_W-1:0] in_phase;
  input wire [VECTOR_W-1:0] in_data;
  input wire [N-1:0] in_full;
  input wire [META_W-1:0] in_meta;
  output wire out_valid;
  output wire [VECTOR_W-1:0] out_data;
  output wire [N-1:0] out_full;
  output wire [META_W-1:0] out_meta;

  integer i;
  integer j;

  // Empty values enter the adders as -0, so an empty operand passes the other one through and
  // two empty operands stay -0. A NaN comes out as the canonical NaN.
  function [VECTOR_W-1:0] fill_empty;
    input [VECTOR_W-1:0] data;
    input [N-1:0] full;
    integer lane;
    begin
      for (lane = 0; lane < N; lane = lane + 1) begin
        fill_empty[lane*VALUE_W+:VALUE_W] = full[lane] ? data[lane*VALUE_W+:VALUE_W] : MINUS_ZERO;
      end
    end
  endfunction

  wire [VECTOR_W-1:0] in_filled = fill_empty(in_data, in_full);
  wire                in_holds = in_combine && in_phase[0];

  // first level operands
  reg  [VECTOR_W-1:0] hold_upper;
  reg  [       N-1:0] hold_upper_full;
  reg                 first_valid_s1;
  reg  [  KIND_W-1:0] first_kind_s1;
  reg  [       N-1:0] first_full_s1;
  reg  [  META_W-1:0] first_meta_s1;
  reg  [VECTOR_W-1:0] first_a_s1;
  reg  [VECTOR_W-1:0] first_b_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_valid_s1 <= 1'b0;
    else if (en) first_valid_s1 <= in_valid && !in_holds;
  end

  // phases 3 and 1 wait for their partner
  always @(posedge clk) begin
    if (en && in_valid) begin
      if (in_holds) begin
        hold_upper      <= in_filled;
        hold_upper_full <= in_full;
      end else begin
        first_kind_s1 <= !in_combine ? KIND_PASS : (in_phase[1] ? KIND_UPPER : KIND_LOWER);
        first_full_s1 <= in_combine ? (in_full | hold_upper_full) : in_full;
        first_meta_s1 <= in_meta;
        first_a_s1    <= in_filled;
        first_b_s1    <= in_combine ? hold_upper : {N{MINUS_ZERO}};
      end
    end
  end

  // first level
  wire [VECTOR_W-1:0] first_sum;
  reg [FIRST_TRACK_W-1:0] first_track[0:QN_FADD_LAT-1];

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_first
      qn_fp_add u_add (
          .clk    (clk),
          .en     (en),
          .in_a   (first_a_s1[g*VALUE_W+:VALUE_W]),
          .in_b   (first_b_s1[g*VALUE_W+:VALUE_W]),
          .out_sum(first_sum[g*VALUE_W+:VALUE_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < QN_FADD_LAT; i = i + 1) first_track[i] <= {FIRST_TRACK_W{1'b0}};
    end else if (en) begin
      first_track[0] <= {first_valid_s1, first_kind_s1, first_full_s1, first_meta_s1};
      for (i = 1; i < QN_FADD_LAT; i = i + 1) first_track[i] <= first_track[i-1];
    end
  end

  wire              first_out_valid;
  wire [KIND_W-1:0] first_out_kind;
  wire [     N-1:0] first_out_full;
  wire [META_W-1:0] first_out_meta;

  assign {first_out_valid, first_out_kind, first_out_full, first_out_meta} =
      first_track[QN_FADD_LAT-1];

  // second level operands
  reg  [VECTOR_W-1:0] hold_sum;
  reg  [       N-1:0] hold_sum_full;
  reg                 second_valid_s6;
  reg  [       N-1:0] second_full_s6;
  reg  [  META_W-1:0] second_meta_s6;
  reg  [VECTOR_W-1:0] second_a_s6;
  reg  [VECTOR_W-1:0] second_b_s6;

  wire                first_out_upper = (first_out_kind == KIND_UPPER);
  wire                first_out_lower = (first_out_kind == KIND_LOWER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) second_valid_s6 <= 1'b0;
    else if (en) second_valid_s6 <= first_out_valid && !first_out_upper;
  end

  always @(posedge clk) begin
    if (en && first_out_valid) begin
      if (first_out_upper) begin
        hold_sum      <= first_sum;
        hold_sum_full <= first_out_full;
      end else begin
        second_full_s6 <= first_out_lower ? (first_out_full | hold_sum_full) : first_out_full;
        second_meta_s6 <= first_out_meta;
        second_a_s6    <= first_sum;
        second_b_s6    <= first_out_lower ? hold_sum : {N{MINUS_ZERO}};
      end
    end
  end

  // second level
  reg [SECOND_TRACK_W-1:0] second_track[0:QN_FADD_LAT-1];

  generate
    for (g = 0; g < N; g = g + 1) begin : g_second
      qn_fp_add u_add (
          .clk    (clk),
          .en     (en),
          .in_a   (second_a_s6[g*VALUE_W+:VALUE_W]),
          .in_b   (second_b_s6[g*VALUE_W+:VALUE_W]),
          .out_sum(out_data[g*VALUE_W+:VALUE_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < QN_FADD_LAT; j = j + 1) second_track[j] <= {SECOND_TRACK_W{1'b0}};
    end else if (en) begin
      second_track[0] <= {second_valid_s6, second_full_s6, second_meta_s6};
      for (j = 1; j < QN_FADD_LAT; j = j + 1) second_track[j] <= second_track[j-1];
    end
  end

  assign {out_valid, out_full, out_meta} = second_track[QN_FADD_LAT-1];

endmodule
