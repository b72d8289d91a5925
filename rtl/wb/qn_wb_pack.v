// Turns result vectors into scratchpad words and sorts them onto the two array write ports. A
// vector becomes one BF16 word, or one or two FP32 words at addr and addr + 1. A word goes to the
// port given by bit 0 of its address, so the two words of a vector never share a port and writes
// to one address always stay in order.
module qn_wb_pack #(
    parameter integer N = 16
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            en,
    input  wire [     7:0] ovf_exp,
    input  wire            ovf_off,
    input  wire            in_valid,
    input  wire [N*32-1:0] in_data,
    input  wire [   N-1:0] in_full,
    input  wire [    12:0] in_addr,
    input  wire            in_write,
    input  wire            in_fp32,
    input  wire            in_two_words,
    input  wire [     4:0] in_cols,
    input  wire            in_grad,
    input  wire            in_end,
    input  wire [     2:0] in_tag,
    output reg  [     1:0] ent_valid,
    output reg  [     1:0] ent_word,
    output reg  [     1:0] ent_fence,
    output reg  [     5:0] ent_tag,
    output reg  [    25:0] ent_addr,
    output reg  [   511:0] ent_data,
    output reg  [     1:0] ent_numeric,
    output reg  [     9:0] ent_nonfinite,
    output reg  [     1:0] ent_overflow
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = 16;
  localparam integer HALF = LANES / 2;
  localparam integer PORTS = 2;
  localparam integer COUNT_W = 5;

  integer i;
  integer q;
  integer entry;

  // lanes past cols and empty lanes become +0
  reg [LANES*32-1:0] lane_value;

  always @(*) begin
    lane_value = {LANES * 32{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (in_full[i] && (i < in_cols)) lane_value[i*32+:32] = in_data[i*32+:32];
    end
  end

  wire [LANES*16-1:0] bf16_word;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_cvt
      qn_f32_to_bf16 u_cvt (
          .in_value (lane_value[g*32+:32]),
          .out_value(bf16_word[g*16+:16])
      );
    end
  endgenerate

  // word stage
  reg                  word_valid_s11;
  reg [ QN_WORD_W-1:0] word_lo_s11;
  reg [ QN_WORD_W-1:0] word_hi_s11;
  reg [QN_SPAD_AW-1:0] addr_lo_s11;
  reg [QN_SPAD_AW-1:0] addr_hi_s11;
  reg                  write_lo_s11;
  reg                  write_hi_s11;
  reg                  fp32_s11;
  reg                  grad_s11;
  reg                  end_s11;
  reg [  QN_TAG_W-1:0] tag_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_valid_s11 <= 1'b0;
    else if (en) word_valid_s11 <= in_valid;
  end

  always @(posedge clk) begin
    if (en && in_valid) begin
      word_lo_s11  <= in_fp32 ? lane_value[0+:QN_WORD_W] : bf16_word;
      word_hi_s11  <= lane_value[HALF*32+:QN_WORD_W];
      addr_lo_s11  <= in_addr;
      addr_hi_s11  <= in_addr + 1'b1;
      write_lo_s11 <= in_write;
      write_hi_s11 <= in_write && in_two_words;
      fp32_s11     <= in_fp32;
      grad_s11     <= in_grad;
      end_s11      <= in_end;
      tag_s11      <= in_tag;
    end
  end

  // screening
  wire [        PORTS-1:0] scr_numeric;
  wire [PORTS*COUNT_W-1:0] scr_nonfinite;
  wire [        PORTS-1:0] scr_overflow;
  wire [              1:0] word_fmt = fp32_s11 ? QN_FMT_FP32 : QN_FMT_BF16;

  qn_wb_screen u_screen_lo (
      .word     (word_lo_s11),
      .fmt      (word_fmt),
      .grad     (grad_s11),
      .ovf_exp  (ovf_exp),
      .ovf_off  (ovf_off),
      .numeric  (scr_numeric[0]),
      .nonfinite(scr_nonfinite[0+:COUNT_W]),
      .overflow (scr_overflow[0])
  );

  qn_wb_screen u_screen_hi (
      .word     (word_hi_s11),
      .fmt      (word_fmt),
      .grad     (grad_s11),
      .ovf_exp  (ovf_exp),
      .ovf_off  (ovf_off),
      .numeric  (scr_numeric[1]),
      .nonfinite(scr_nonfinite[COUNT_W+:COUNT_W]),
      .overflow (scr_overflow[1])
  );

  // port sort, a group end fences both ports
  reg [PORTS-1:0] take_lo;
  reg [PORTS-1:0] take_hi;

  always @(*) begin
    for (q = 0; q < PORTS; q = q + 1) begin
      take_lo[q] = write_lo_s11 && (addr_lo_s11[0] == q[0]);
      take_hi[q] = write_hi_s11 && (addr_hi_s11[0] == q[0]);
    end
  end

  wire [PORTS-1:0] take_any = take_lo | take_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {PORTS{1'b0}};
      ent_word  <= {PORTS{1'b0}};
      ent_fence <= {PORTS{1'b0}};
    end else if (en) begin
      ent_word  <= {PORTS{word_valid_s11}} & take_any;
      ent_fence <= {PORTS{word_valid_s11 && end_s11}};
      ent_valid <= {PORTS{word_valid_s11}} & (take_any | {PORTS{end_s11}});
    end
  end

  always @(posedge clk) begin
    if (en && word_valid_s11) begin
      for (entry = 0; entry < PORTS; entry = entry + 1) begin
        ent_tag[entry*QN_TAG_W+:QN_TAG_W] <= tag_s11;
        ent_addr[entry*QN_SPAD_AW+:QN_SPAD_AW] <= take_hi[entry] ? addr_hi_s11 : addr_lo_s11;
        ent_data[entry*QN_WORD_W+:QN_WORD_W] <= take_hi[entry] ? word_hi_s11 : word_lo_s11;
        ent_numeric[entry] <= take_hi[entry] ? scr_numeric[1] : scr_numeric[0];
        ent_nonfinite[entry*COUNT_W+:COUNT_W] <=
            take_hi[entry] ? scr_nonfinite[COUNT_W+:COUNT_W] : scr_nonfinite[0+:COUNT_W];
        ent_overflow[entry] <= take_hi[entry] ? scr_overflow[1] : scr_overflow[0];
      end
    end
  end

endmodule
