// Turns result vectors into scratchpad words and sorts them onto the two array write ports. A
// vector becomes one BF16 word, or one or two FP32 words at addr and addr + 1. A word goes to the
// port given by bit 0 of its address, so the two words of a vector never share a port and writes
// to one address always stay in order. With N < 16 a vector fills only part of a word, so we
// collect the column tiles of a word in a buffer and write the word with the tile that completes
// it.
module qn_wb_pack #(
    parameter integer N = 16,
    parameter integer INDEX_W = $clog2(N) + 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               en,
    input  wire [        7:0] ovf_exp,
    input  wire               ovf_off,
    input  wire               in_valid,
    input  wire [   N*32-1:0] in_data,
    input  wire [      N-1:0] in_full,
    input  wire [       12:0] in_addr,
    input  wire               in_write,
    input  wire               in_fp32,
    input  wire               in_two_words,
    input  wire [        4:0] in_cols,
    input  wire [        1:0] in_lane_tile,
    input  wire               in_complete,
    input  wire [INDEX_W-1:0] in_index,
    input  wire               in_grad,
    input  wire               in_end,
    input  wire [        2:0] in_tag,
    output reg  [        1:0] ent_valid,
    output reg  [        1:0] ent_word,
    output reg  [        1:0] ent_fence,
    output reg  [        5:0] ent_tag,
    output reg  [       25:0] ent_addr,
    output reg  [      511:0] ent_data,
    output reg  [        1:0] ent_numeric,
    output reg  [        9:0] ent_nonfinite,
    output reg  [        1:0] ent_overflow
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
  reg [           1:0] lane_tile_s11;
  reg                  complete_s11;
  reg [   INDEX_W-1:0] index_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_valid_s11 <= 1'b0;
    else if (en) word_valid_s11 <= in_valid;
  end

  always @(posedge clk) begin
    if (en && in_valid) begin
      word_lo_s11   <= in_fp32 ? lane_value[0+:QN_WORD_W] : bf16_word;
      word_hi_s11   <= lane_value[HALF*32+:QN_WORD_W];
      addr_lo_s11   <= in_addr;
      addr_hi_s11   <= in_addr + 1'b1;
      write_lo_s11  <= in_write;
      write_hi_s11  <= in_write && in_two_words;
      fp32_s11      <= in_fp32;
      grad_s11      <= in_grad;
      end_s11       <= in_end;
      tag_s11       <= in_tag;
      lane_tile_s11 <= in_lane_tile;
      complete_s11  <= in_complete;
      index_s11     <= in_index;
    end
  end

  // word assembly
  wire                  word_valid;
  wire [ QN_WORD_W-1:0] word_lo;
  wire [ QN_WORD_W-1:0] word_hi;
  wire [QN_SPAD_AW-1:0] addr_lo;
  wire [QN_SPAD_AW-1:0] addr_hi;
  wire                  write_lo;
  wire                  write_hi;
  wire                  word_fp32;
  wire                  word_grad;
  wire                  word_end;
  wire [  QN_TAG_W-1:0] word_tag;

  generate
    if (N == LANES) begin : g_whole
      wire unused_assembly = ^{lane_tile_s11, complete_s11, index_s11};
      assign word_valid = word_valid_s11;
      assign word_lo    = word_lo_s11;
      assign word_hi    = word_hi_s11;
      assign addr_lo    = addr_lo_s11;
      assign addr_hi    = addr_hi_s11;
      assign write_lo   = write_lo_s11;
      assign write_hi   = write_hi_s11;
      assign word_fp32  = fp32_s11;
      assign word_grad  = grad_s11;
      assign word_end   = end_s11;
      assign word_tag   = tag_s11;
    end else begin : g_assemble
      // A unit is the N lanes of one BF16 tile, an FP32 tile takes two of them.
      localparam integer UNIT_W = N * 16;
      localparam integer UNITS = QN_WORD_W / UNIT_W;
      localparam integer ENTRIES = N * QN_PHASES;

      reg [QN_WORD_W-1:0] part[0:ENTRIES-1];
      wire [2:0] unit_pos = fp32_s11 ? {lane_tile_s11, 1'b0} : {1'b0, lane_tile_s11};
      wire [QN_WORD_W-1:0] placed = word_lo_s11 << (unit_pos * UNIT_W);
      wire [QN_WORD_W-1:0] earlier = part[index_s11];
      wire [QN_WORD_W-1:0] merged;

      genvar gu;
      for (gu = 0; gu < UNITS; gu = gu + 1) begin : g_unit
        assign merged[gu*UNIT_W+:UNIT_W] = (gu < unit_pos) ? earlier[gu*UNIT_W+:UNIT_W] :
            placed[gu*UNIT_W+:UNIT_W];
      end

      reg                  valid_s12;
      reg [ QN_WORD_W-1:0] word_lo_s12;
      reg [ QN_WORD_W-1:0] word_hi_s12;
      reg [QN_SPAD_AW-1:0] addr_lo_s12;
      reg [QN_SPAD_AW-1:0] addr_hi_s12;
      reg                  write_lo_s12;
      reg                  write_hi_s12;
      reg                  fp32_s12;
      reg                  grad_s12;
      reg                  end_s12;
      reg [  QN_TAG_W-1:0] tag_s12;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) valid_s12 <= 1'b0;
        else if (en) valid_s12 <= word_valid_s11;
      end

      always @(posedge clk) begin
        if (en && word_valid_s11) begin
          part[index_s11] <= merged;
          word_lo_s12     <= merged;
          word_hi_s12     <= word_hi_s11;
          addr_lo_s12     <= addr_lo_s11;
          addr_hi_s12     <= addr_hi_s11;
          write_lo_s12    <= write_lo_s11 && complete_s11;
          write_hi_s12    <= write_hi_s11 && complete_s11;
          fp32_s12        <= fp32_s11;
          grad_s12        <= grad_s11;
          end_s12         <= end_s11;
          tag_s12         <= tag_s11;
        end
      end

      assign word_valid = valid_s12;
      assign word_lo    = word_lo_s12;
      assign word_hi    = word_hi_s12;
      assign addr_lo    = addr_lo_s12;
      assign addr_hi    = addr_hi_s12;
      assign write_lo   = write_lo_s12;
      assign write_hi   = write_hi_s12;
      assign word_fp32  = fp32_s12;
      assign word_grad  = grad_s12;
      assign word_end   = end_s12;
      assign word_tag   = tag_s12;
    end
  endgenerate

  // screening
  wire [        PORTS-1:0] scr_numeric;
  wire [PORTS*COUNT_W-1:0] scr_nonfinite;
  wire [        PORTS-1:0] scr_overflow;
  wire [              1:0] word_fmt = word_fp32 ? QN_FMT_FP32 : QN_FMT_BF16;

  qn_wb_screen u_screen_lo (
      .word     (word_lo),
      .fmt      (word_fmt),
      .grad     (word_grad),
      .ovf_exp  (ovf_exp),
      .ovf_off  (ovf_off),
      .numeric  (scr_numeric[0]),
      .nonfinite(scr_nonfinite[0+:COUNT_W]),
      .overflow (scr_overflow[0])
  );

  qn_wb_screen u_screen_hi (
      .word     (word_hi),
      .fmt      (word_fmt),
      .grad     (word_grad),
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
      take_lo[q] = write_lo && (addr_lo[0] == q[0]);
      take_hi[q] = write_hi && (addr_hi[0] == q[0]);
    end
  end

  wire [PORTS-1:0] take_any = take_lo | take_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {PORTS{1'b0}};
      ent_word  <= {PORTS{1'b0}};
      ent_fence <= {PORTS{1'b0}};
    end else if (en) begin
      ent_word  <= {PORTS{word_valid}} & take_any;
      ent_fence <= {PORTS{word_valid && word_end}};
      ent_valid <= {PORTS{word_valid}} & (take_any | {PORTS{word_end}});
    end
  end

  always @(posedge clk) begin
    if (en && word_valid) begin
      for (entry = 0; entry < PORTS; entry = entry + 1) begin
        ent_tag[entry*QN_TAG_W+:QN_TAG_W] <= word_tag;
        ent_addr[entry*QN_SPAD_AW+:QN_SPAD_AW] <= take_hi[entry] ? addr_hi : addr_lo;
        ent_data[entry*QN_WORD_W+:QN_WORD_W] <= take_hi[entry] ? word_hi : word_lo;
        ent_numeric[entry] <= take_hi[entry] ? scr_numeric[1] : scr_numeric[0];
        ent_nonfinite[entry*COUNT_W+:COUNT_W] <=
            take_hi[entry] ? scr_nonfinite[COUNT_W+:COUNT_W] : scr_nonfinite[0+:COUNT_W];
        ent_overflow[entry] <= take_hi[entry] ? scr_overflow[1] : scr_overflow[0];
      end
    end
  end

endmodule
