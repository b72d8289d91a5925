// Output queue of the vector unit. It turns the lane results of each finished chain pass into
// scratchpad words (BF16 pairs of halves, FP32 words, pooled words and the MAXPOOL mask word),
// merges them with the channel words of qn_vec_tree and holds them in a FIFO for the write-back
// port. The FIFO never fills because qn_vec reserves room for every word before a group starts
// and releases one reservation for each out_pop.
module qn_vec_out #(
    parameter integer DEPTH = 16
) (
    clk,
    rst_n,
    done_valid,
    done_half,
    done_wide,
    done_fp32,
    done_last,
    done_grad,
    done_pool,
    done_mask,
    done_upper,
    done_complete,
    done_act,
    done_addr,
    done_mask_addr,
    done_tag,
    done_index,
    lane_results,
    tree_word_valid,
    tree_word_addr,
    tree_word_data,
    tree_word_fp32,
    tree_word_last,
    tree_word_tag,
    out_pop,
    vec_wb_valid,
    wb_vec_ready,
    vec_wb_addr,
    vec_wb_data,
    vec_wb_fmt,
    vec_wb_grad,
    vec_wb_last,
    vec_wb_tag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_W = QN_SPAD_AW;
  localparam integer WORD_W = QN_WORD_W;
  localparam integer HALF_W = QN_WORD_W / 2;
  localparam integer FMT_W = 2;
  localparam integer LANES = 8;
  localparam integer FP32_W = 32;
  localparam integer BF16_W = 16;
  localparam integer INDEX_W = 2;

  input wire clk;
  input wire rst_n;
  input wire done_valid;
  input wire done_half;
  input wire done_wide;
  input wire done_fp32;
  input wire done_last;
  input wire done_grad;
  input wire done_pool;
  input wire done_mask;
  input wire done_upper;
  input wire done_complete;
  input wire [LANES-1:0] done_act;
  input wire [ADDR_W-1:0] done_addr;
  input wire [ADDR_W-1:0] done_mask_addr;
  input wire [QN_TAG_W-1:0] done_tag;
  input wire [QN_RING_IDX_W-1:0] done_index;
  input wire [WORD_W-1:0] lane_results;
  input wire tree_word_valid;
  input wire [ADDR_W-1:0] tree_word_addr;
  input wire [WORD_W-1:0] tree_word_data;
  input wire tree_word_fp32;
  input wire tree_word_last;
  input wire [QN_TAG_W-1:0] tree_word_tag;
  output wire out_pop;
  output reg vec_wb_valid;
  input wire wb_vec_ready;
  output wire [ADDR_W-1:0] vec_wb_addr;
  output wire [WORD_W-1:0] vec_wb_data;
  output wire [FMT_W-1:0] vec_wb_fmt;
  output wire vec_wb_grad;
  output wire vec_wb_last;
  output wire [QN_TAG_W-1:0] vec_wb_tag;

  // Lane values
  reg [LANES*FP32_W-1:0] fp32_word;
  reg [LANES*BF16_W-1:0] mask_half;
  reg [LANES*BF16_W-1:0] bf16_low;
  reg [LANES*BF16_W-1:0] mask_low;
  wire [LANES*BF16_W-1:0] bf16_half;

  integer lane_index;
  always @(*) begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      fp32_word[lane_index*FP32_W+:FP32_W] =
          done_act[lane_index] ? lane_results[lane_index*FP32_W+:FP32_W] : {FP32_W{1'b0}};
      mask_half[lane_index*BF16_W+:BF16_W] = done_act[lane_index] ?
          {{(BF16_W - INDEX_W) {1'b0}}, done_index[INDEX_W*lane_index+:INDEX_W]} : {BF16_W{1'b0}};
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_round
      qn_f32_to_bf16 u_round (
          .in_value (fp32_word[lane*FP32_W+:FP32_W]),
          .out_value(bf16_half[lane*BF16_W+:BF16_W])
      );
    end
  endgenerate

  wire low_store = done_valid && (done_pool ? !done_upper : !done_half);

  always @(posedge clk) begin
    if (low_store) bf16_low <= bf16_half;
    if (low_store && done_mask) mask_low <= mask_half;
  end

  // Element-wise and sigmoid words
  wire element_push = done_valid && !done_pool &&
      (done_fp32 ? (!done_half || done_wide) : done_half);
  wire element_last = done_last && (done_fp32 ? (done_half || !done_wide) : done_half);
  wire [ADDR_W-1:0] element_addr = done_addr + {{(ADDR_W - 1) {1'b0}}, done_fp32 && done_half};
  wire [WORD_W-1:0] element_data = done_fp32 ? fp32_word : {bf16_half, bf16_low};

  // Pooled words
  wire pool_push = done_valid && done_pool && (done_fp32 || done_complete);
  wire [WORD_W-1:0] pool_data = done_fp32 ? fp32_word :
      (done_upper ? {bf16_half, bf16_low} : {{HALF_W{1'b0}}, bf16_half});

  // The mask word goes out one cycle after its pooled word, because both are pushed into the same
  // FIFO port.
  reg mask_push;
  reg [ADDR_W-1:0] mask_addr;
  reg [WORD_W-1:0] mask_data;
  reg mask_last;
  reg [QN_TAG_W-1:0] mask_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask_push <= 1'b0;
    else mask_push <= done_valid && done_pool && done_mask && done_complete;
  end

  always @(posedge clk) begin
    mask_addr <= done_mask_addr;
    mask_data <= done_upper ? {mask_half, mask_low} : {{HALF_W{1'b0}}, mask_half};
    mask_last <= done_last;
    mask_tag  <= done_tag;
  end

  wire main_push = element_push || pool_push;
  wire [ADDR_W-1:0] main_addr = done_pool ? done_addr : element_addr;
  wire [WORD_W-1:0] main_data = done_pool ? pool_data : element_data;
  wire main_last = done_pool ? (done_last && !done_mask) : element_last;

  // Output FIFO
  localparam integer ENTRY_W = ADDR_W + WORD_W + FMT_W + 1 + 1 + QN_TAG_W;

  wire out_push = main_push || mask_push || tree_word_valid;
  reg [ENTRY_W-1:0] out_push_data;
  always @(*) begin
    if (tree_word_valid)
      out_push_data = {
        tree_word_addr,
        tree_word_data,
        tree_word_fp32 ? QN_FMT_FP32 : QN_FMT_BF16,
        1'b1,
        tree_word_last,
        tree_word_tag
      };
    else if (mask_push)
      out_push_data = {mask_addr, mask_data, QN_FMT_RAW, 1'b0, mask_last, mask_tag};
    else
      out_push_data = {
        main_addr, main_data, done_fp32 ? QN_FMT_FP32 : QN_FMT_BF16, done_grad, main_last, done_tag
      };
  end

  // Only the bound checker looks at this, because the reservations keep the FIFO from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire out_head_valid;

  // The FIFO reads a word out on its pop, so its output is the write-back register. The reservation
  // counter of qn_vec replaces the fill count.
  /* verilator lint_off PINCONNECTEMPTY */
  qn_fifo_rf #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data (out_push_data),
      .pop_valid (out_head_valid),
      .pop_ready (out_pop),
      .out_data  ({vec_wb_addr, vec_wb_data, vec_wb_fmt, vec_wb_grad, vec_wb_last, vec_wb_tag}),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign out_pop = out_head_valid && (!vec_wb_valid || wb_vec_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vec_wb_valid <= 1'b0;
    else if (out_pop) vec_wb_valid <= 1'b1;
    else if (wb_vec_ready) vec_wb_valid <= 1'b0;
  end

endmodule
