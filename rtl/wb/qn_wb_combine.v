// Two levels of FP32 adders that every drained vector passes through. In a combine group the
// first level adds the phase pairs (a3 + a2) and (a1 + a0) and the second level adds the two sums,
// giving one vector per row. Outside a combine group both levels add -0 to every value, which
// leaves it unchanged, so every group sees the same latency and the output keeps input order.
module qn_wb_combine #(
    parameter integer N      = 16,
    parameter integer META_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              en,
    input  wire              in_valid,
    input  wire              in_combine,
    input  wire [       1:0] in_phase,
    input  wire [  N*32-1:0] in_data,
    input  wire [     N-1:0] in_full,
    input  wire [META_W-1:0] in_meta,
    output wire              out_valid,
    output wire [  N*32-1:0] out_data,
    output wire [     N-1:0] out_full,
    output wire [META_W-1:0] out_meta
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VEC_W = N * 32;
  localparam [31:0] NEG_ZERO = 32'h8000_0000;
  localparam [1:0] KIND_PASS = 2'd0;
  localparam [1:0] KIND_UPPER = 2'd1;
  localparam [1:0] KIND_LOWER = 2'd2;
  localparam integer TRACK_W = 1 + 2 + N + META_W;

  integer i;

  // Empty values enter the adders as -0, so an empty operand passes the other one through and
  // two empty operands stay -0. A NaN comes out as the canonical NaN.
  function [VEC_W-1:0] fill_empty;
    input [VEC_W-1:0] data;
    input [N-1:0] full;
    integer lane;
    begin
      for (lane = 0; lane < N; lane = lane + 1) begin
        fill_empty[lane*32+:32] = full[lane] ? data[lane*32+:32] : NEG_ZERO;
      end
    end
  endfunction

  wire [ VEC_W-1:0] in_filled = fill_empty(in_data, in_full);
  wire              in_holds = in_combine && in_phase[0];

  // first level operands
  reg  [ VEC_W-1:0] hold_upper;
  reg  [     N-1:0] hold_upper_full;
  reg               l1_valid_s1;
  reg  [       1:0] l1_kind_s1;
  reg  [     N-1:0] l1_full_s1;
  reg  [META_W-1:0] l1_meta_s1;
  reg  [ VEC_W-1:0] l1_a_s1;
  reg  [ VEC_W-1:0] l1_b_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) l1_valid_s1 <= 1'b0;
    else if (en) l1_valid_s1 <= in_valid && !in_holds;
  end

  // phases 3 and 1 wait for their partner
  always @(posedge clk) begin
    if (en && in_valid) begin
      if (in_holds) begin
        hold_upper      <= in_filled;
        hold_upper_full <= in_full;
      end else begin
        l1_kind_s1 <= !in_combine ? KIND_PASS : (in_phase[1] ? KIND_UPPER : KIND_LOWER);
        l1_full_s1 <= in_combine ? (in_full | hold_upper_full) : in_full;
        l1_meta_s1 <= in_meta;
        l1_a_s1    <= in_filled;
        l1_b_s1    <= in_combine ? hold_upper : {N{NEG_ZERO}};
      end
    end
  end

  // first level
  wire [  VEC_W-1:0] l1_sum;
  reg  [TRACK_W-1:0] l1_track[0:QN_FADD_LAT-1];

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_l1
      qn_fp_add u_add (
          .clk    (clk),
          .en     (en),
          .in_a   (l1_a_s1[g*32+:32]),
          .in_b   (l1_b_s1[g*32+:32]),
          .out_sum(l1_sum[g*32+:32])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < QN_FADD_LAT; i = i + 1) l1_track[i] <= {TRACK_W{1'b0}};
    end else if (en) begin
      l1_track[0] <= {l1_valid_s1, l1_kind_s1, l1_full_s1, l1_meta_s1};
      for (i = 1; i < QN_FADD_LAT; i = i + 1) l1_track[i] <= l1_track[i-1];
    end
  end

  wire              l1_out_valid;
  wire [       1:0] l1_out_kind;
  wire [     N-1:0] l1_out_full;
  wire [META_W-1:0] l1_out_meta;

  assign {l1_out_valid, l1_out_kind, l1_out_full, l1_out_meta} = l1_track[QN_FADD_LAT-1];

  // second level operands
  reg  [ VEC_W-1:0] hold_sum;
  reg  [     N-1:0] hold_sum_full;
  reg               l2_valid_s6;
  reg  [     N-1:0] l2_full_s6;
  reg  [META_W-1:0] l2_meta_s6;
  reg  [ VEC_W-1:0] l2_a_s6;
  reg  [ VEC_W-1:0] l2_b_s6;

  wire              l1_out_upper = (l1_out_kind == KIND_UPPER);
  wire              l1_out_lower = (l1_out_kind == KIND_LOWER);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) l2_valid_s6 <= 1'b0;
    else if (en) l2_valid_s6 <= l1_out_valid && !l1_out_upper;
  end

  always @(posedge clk) begin
    if (en && l1_out_valid) begin
      if (l1_out_upper) begin
        hold_sum      <= l1_sum;
        hold_sum_full <= l1_out_full;
      end else begin
        l2_full_s6 <= l1_out_lower ? (l1_out_full | hold_sum_full) : l1_out_full;
        l2_meta_s6 <= l1_out_meta;
        l2_a_s6    <= l1_sum;
        l2_b_s6    <= l1_out_lower ? hold_sum : {N{NEG_ZERO}};
      end
    end
  end

  // second level
  reg [N+META_W:0] l2_track[0:QN_FADD_LAT-1];

  generate
    for (g = 0; g < N; g = g + 1) begin : g_l2
      qn_fp_add u_add (
          .clk    (clk),
          .en     (en),
          .in_a   (l2_a_s6[g*32+:32]),
          .in_b   (l2_b_s6[g*32+:32]),
          .out_sum(out_data[g*32+:32])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < QN_FADD_LAT; i = i + 1) l2_track[i] <= {(N + META_W + 1) {1'b0}};
    end else if (en) begin
      l2_track[0] <= {l2_valid_s6, l2_full_s6, l2_meta_s6};
      for (i = 1; i < QN_FADD_LAT; i = i + 1) l2_track[i] <= l2_track[i-1];
    end
  end

  assign {out_valid, out_full, out_meta} = l2_track[QN_FADD_LAT-1];

endmodule
