// Turns result vectors into scratchpad words and sorts them onto the two array write ports. A
// vector becomes one BF16 word, or one or two FP32 words at addr and addr + 1. A word goes to the
// port given by bit 0 of its address, so the two words of a vector never share a port and writes
// to one address always stay in order. With N < 16 a vector fills only part of a word, so we
// collect the tiles of a word in a buffer and write the word with the tile that completes it.
module qn_wb_pack #(
    parameter integer N = 16
) (
    clk,
    rst_n,
    en,
    overflow_exp,
    overflow_disabled,
    in_valid,
    in_data,
    in_full,
    in_addr,
    in_write,
    in_fp32,
    in_two_words,
    in_lanes,
    in_lane_tile,
    in_complete,
    in_index,
    in_grad,
    in_end,
    in_tag,
    entry_valid,
    entry_word,
    entry_fence,
    entry_tag,
    entry_addr,
    entry_data,
    entry_numeric,
    entry_nonfinite,
    entry_overflow
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VALUE_W = 32;
  localparam integer BF16_W = 16;
  localparam integer FORMAT_W = 2;
  localparam integer EXP_W = 8;
  localparam integer LANES = QN_WORD_W / BF16_W;
  localparam integer HALF = LANES / 2;
  localparam integer PORTS = 2;
  localparam integer MIN_ARRAY_DIM = 4;
  localparam integer LANE_COUNT_W = $clog2(LANES + 1);
  localparam integer LANE_TILE_W = $clog2(LANES / MIN_ARRAY_DIM);
  localparam integer INDEX_W = $clog2(N) + $clog2(QN_PHASES);
  localparam integer NONFINITE_W = $clog2(LANES + 1);

  input wire clk;
  input wire rst_n;
  input wire en;
  input wire [EXP_W-1:0] overflow_exp;
  input wire overflow_disabled;
  input wire in_valid;
  input wire [N*VALUE_W-1:0] in_data;
  input wire [N-1:0] in_full;
  input wire [QN_SPAD_AW-1:0] in_addr;
  input wire in_write;
  input wire in_fp32;
  input wire in_two_words;
  input wire [LANE_COUNT_W-1:0] in_lanes;
  input wire [LANE_TILE_W-1:0] in_lane_tile;
  input wire in_complete;
  input wire [INDEX_W-1:0] in_index;
  input wire in_grad;
  input wire in_end;
  input wire [QN_TAG_W-1:0] in_tag;
  output reg [PORTS-1:0] entry_valid;
  output reg [PORTS-1:0] entry_word;
  output reg [PORTS-1:0] entry_fence;
  output reg [PORTS*QN_TAG_W-1:0] entry_tag;
  output reg [PORTS*QN_SPAD_AW-1:0] entry_addr;
  output reg [PORTS*QN_WORD_W-1:0] entry_data;
  output reg [PORTS-1:0] entry_numeric;
  output reg [PORTS*NONFINITE_W-1:0] entry_nonfinite;
  output reg [PORTS-1:0] entry_overflow;

  integer i;
  integer port;
  integer sort_port;

  // lanes past the lane count and empty lanes become +0
  reg [LANES*VALUE_W-1:0] lane_value;

  always @(*) begin
    lane_value = {LANES * VALUE_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (in_full[i] && (i < in_lanes)) begin
        lane_value[i*VALUE_W+:VALUE_W] = in_data[i*VALUE_W+:VALUE_W];
      end
    end
  end

  wire [LANES*BF16_W-1:0] bf16_word;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_convert
      qn_f32_to_bf16 u_convert (
          .in_value (lane_value[g*VALUE_W+:VALUE_W]),
          .out_value(bf16_word[g*BF16_W+:BF16_W])
      );
    end
  endgenerate

  // word stage
  reg                   word_valid_s12;
  reg [  QN_WORD_W-1:0] word_lo_s12;
  reg [  QN_WORD_W-1:0] word_hi_s12;
  reg [ QN_SPAD_AW-1:0] addr_lo_s12;
  reg [ QN_SPAD_AW-1:0] addr_hi_s12;
  reg                   write_lo_s12;
  reg                   write_hi_s12;
  reg                   fp32_s12;
  reg                   grad_s12;
  reg                   end_s12;
  reg [   QN_TAG_W-1:0] tag_s12;
  reg [LANE_TILE_W-1:0] lane_tile_s12;
  reg                   complete_s12;
  reg [    INDEX_W-1:0] index_s12;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) word_valid_s12 <= 1'b0;
    else if (en) word_valid_s12 <= in_valid;
  end

  always @(posedge clk) begin
    if (en && in_valid) begin
      word_lo_s12   <= in_fp32 ? lane_value[0+:QN_WORD_W] : bf16_word;
      word_hi_s12   <= lane_value[HALF*VALUE_W+:QN_WORD_W];
      addr_lo_s12   <= in_addr;
      addr_hi_s12   <= in_addr + 1'b1;
      write_lo_s12  <= in_write;
      write_hi_s12  <= in_write && in_two_words;
      fp32_s12      <= in_fp32;
      grad_s12      <= in_grad;
      end_s12       <= in_end;
      tag_s12       <= in_tag;
      lane_tile_s12 <= in_lane_tile;
      complete_s12  <= in_complete;
      index_s12     <= in_index;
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
      wire unused_assembly = ^{lane_tile_s12, complete_s12, index_s12};
      assign word_valid = word_valid_s12;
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
    end else begin : g_assemble
      // A unit is the N lanes of one BF16 tile, an FP32 tile takes two of them.
      localparam integer UNIT_W = N * BF16_W;
      localparam integer UNITS = QN_WORD_W / UNIT_W;
      localparam integer ENTRIES = N * QN_PHASES;

      reg [QN_WORD_W-1:0] part[0:ENTRIES-1];
      wire [LANE_TILE_W:0] unit_position = fp32_s12 ? {lane_tile_s12, 1'b0} : {1'b0, lane_tile_s12};
      wire [QN_WORD_W-1:0] placed = word_lo_s12 << (unit_position * UNIT_W);
      wire [QN_WORD_W-1:0] earlier = part[index_s12];
      wire [QN_WORD_W-1:0] merged;

      genvar gu;
      for (gu = 0; gu < UNITS; gu = gu + 1) begin : g_unit
        assign merged[gu*UNIT_W+:UNIT_W] = (gu < unit_position) ? earlier[gu*UNIT_W+:UNIT_W] :
            placed[gu*UNIT_W+:UNIT_W];
      end

      reg                  valid_s13;
      reg [ QN_WORD_W-1:0] word_lo_s13;
      reg [ QN_WORD_W-1:0] word_hi_s13;
      reg [QN_SPAD_AW-1:0] addr_lo_s13;
      reg [QN_SPAD_AW-1:0] addr_hi_s13;
      reg                  write_lo_s13;
      reg                  write_hi_s13;
      reg                  fp32_s13;
      reg                  grad_s13;
      reg                  end_s13;
      reg [  QN_TAG_W-1:0] tag_s13;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) valid_s13 <= 1'b0;
        else if (en) valid_s13 <= word_valid_s12;
      end

      always @(posedge clk) begin
        if (en && word_valid_s12) begin
          part[index_s12] <= merged;
          word_lo_s13     <= merged;
          word_hi_s13     <= word_hi_s12;
          addr_lo_s13     <= addr_lo_s12;
          addr_hi_s13     <= addr_hi_s12;
          write_lo_s13    <= write_lo_s12 && complete_s12;
          write_hi_s13    <= write_hi_s12 && complete_s12;
          fp32_s13        <= fp32_s12;
          grad_s13        <= grad_s12;
          end_s13         <= end_s12;
          tag_s13         <= tag_s12;
        end
      end

      assign word_valid = valid_s13;
      assign word_lo    = word_lo_s13;
      assign word_hi    = word_hi_s13;
      assign addr_lo    = addr_lo_s13;
      assign addr_hi    = addr_hi_s13;
      assign write_lo   = write_lo_s13;
      assign write_hi   = write_hi_s13;
      assign word_fp32  = fp32_s13;
      assign word_grad  = grad_s13;
      assign word_end   = end_s13;
      assign word_tag   = tag_s13;
    end
  endgenerate

  // screening
  wire [            PORTS-1:0] screen_numeric;
  wire [PORTS*NONFINITE_W-1:0] screen_nonfinite;
  wire [            PORTS-1:0] screen_overflow;
  wire [         FORMAT_W-1:0] word_format = word_fp32 ? QN_FMT_FP32 : QN_FMT_BF16;

  qn_wb_screen u_screen_lo (
      .word             (word_lo),
      .format           (word_format),
      .grad             (word_grad),
      .overflow_exp     (overflow_exp),
      .overflow_disabled(overflow_disabled),
      .numeric          (screen_numeric[0]),
      .nonfinite        (screen_nonfinite[0+:NONFINITE_W]),
      .overflow         (screen_overflow[0])
  );

  qn_wb_screen u_screen_hi (
      .word             (word_hi),
      .format           (word_format),
      .grad             (word_grad),
      .overflow_exp     (overflow_exp),
      .overflow_disabled(overflow_disabled),
      .numeric          (screen_numeric[1]),
      .nonfinite        (screen_nonfinite[NONFINITE_W+:NONFINITE_W]),
      .overflow         (screen_overflow[1])
  );

  wire [NONFINITE_W-1:0] nonfinite_lo = screen_nonfinite[0+:NONFINITE_W];
  wire [NONFINITE_W-1:0] nonfinite_hi = screen_nonfinite[NONFINITE_W+:NONFINITE_W];

  // port sort, a group end fences both ports
  reg [PORTS-1:0] take_lo;
  reg [PORTS-1:0] take_hi;

  always @(*) begin
    for (sort_port = 0; sort_port < PORTS; sort_port = sort_port + 1) begin
      take_lo[sort_port] = write_lo && (addr_lo[0] == sort_port[0]);
      take_hi[sort_port] = write_hi && (addr_hi[0] == sort_port[0]);
    end
  end

  wire [PORTS-1:0] take_any = take_lo | take_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {PORTS{1'b0}};
      entry_word  <= {PORTS{1'b0}};
      entry_fence <= {PORTS{1'b0}};
    end else if (en) begin
      entry_word  <= {PORTS{word_valid}} & take_any;
      entry_fence <= {PORTS{word_valid && word_end}};
      entry_valid <= {PORTS{word_valid}} & (take_any | {PORTS{word_end}});
    end
  end

  always @(posedge clk) begin
    if (en && word_valid) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        entry_tag[port*QN_TAG_W+:QN_TAG_W] <= word_tag;
        entry_addr[port*QN_SPAD_AW+:QN_SPAD_AW] <= take_hi[port] ? addr_hi : addr_lo;
        entry_data[port*QN_WORD_W+:QN_WORD_W] <= take_hi[port] ? word_hi : word_lo;
        entry_numeric[port] <= take_hi[port] ? screen_numeric[1] : screen_numeric[0];
        entry_nonfinite[port*NONFINITE_W+:NONFINITE_W] <=
            take_hi[port] ? nonfinite_hi : nonfinite_lo;
        entry_overflow[port] <= take_hi[port] ? screen_overflow[1] : screen_overflow[0];
      end
    end
  end

endmodule
