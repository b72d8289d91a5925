// Loop and address generator of the mode A commands.
// We decode a convolution or an outer product, derive its sizes in a short setup pipeline and walk
// its blocks. A convolution block is (channel tile, group of four output rows, column tile) and
// gets one group record per (reduction channel, ky). An outer product block is (neuron tile, up to
// four column tiles, slice of N features) and gets one group per image, after two discard groups
// that move the first preloads of an accumulating command into the accumulators.
module qn_dist_conv #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer CMD_W = 128,
    parameter integer TAG_W = 3,
    parameter integer TILE_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire             start,
    input wire [CMD_W-1:0] start_cmd,
    input wire [TAG_W-1:0] start_tag,

    // command constants
    output wire [    AW-1:0] cst_kernel,
    output reg  [       4:0] cst_k,
    output reg  [       8:0] cst_taps,
    output reg  [    AW-1:0] cst_kernel_tile_words,
    output reg  [       6:0] cst_cin,
    output reg  [       6:0] cst_cout,
    output reg  [TILE_W-1:0] cst_channel_tiles,
    output reg  [       8:0] cst_blocks,
    output wire [       2:0] cst_row_words,
    output wire [      15:0] cst_last_mask,
    output reg               ktrans_start,
    output reg               pre_start,
    output reg  [       7:0] cst_target_words,
    output reg  [      10:0] cst_neurons,
    output reg  [       6:0] cst_full_tiles,
    output reg  [       3:0] cst_partial_features,
    output wire [    AW-1:0] cst_target,

    // group records
    output reg                    grp_valid,
    input  wire                   grp_ready,
    output reg  [         AW-1:0] grp_row_addr,
    output reg  [         AW-1:0] grp_kern_addr,
    output reg  [           15:0] grp_need,
    output reg  [            2:0] grp_last_word,
    output reg  [            3:0] grp_shift,
    output reg  [            4:0] grp_kern_words,
    output reg  [          N-1:0] grp_row_act,
    output reg  [$clog2(N+1)-1:0] grp_row_cnt,
    output reg  [          N-1:0] grp_out_mask,
    output reg  [            3:0] grp_kmax,
    output reg  [            3:0] grp_klane,
    output reg                    grp_blk_last,
    output reg                    grp_cmd_last,
    output reg  [         AW-1:0] grp_desc_base,
    output reg  [         AW-1:0] grp_desc_row_stride,
    output reg  [         AW-1:0] grp_desc_phase_stride,
    output reg                    grp_desc_fp32,
    output reg  [            1:0] grp_desc_words,
    output reg  [            4:0] grp_desc_rows,
    output reg  [            2:0] grp_desc_phases,
    output reg  [            4:0] grp_desc_cols,
    output reg  [            1:0] grp_desc_lane_tile,
    output reg                    grp_desc_complete,
    output reg                    grp_desc_grad,
    output reg  [      TAG_W-1:0] grp_desc_tag,
    output reg                    grp_desc_discard,
    output reg                    grp_no_kern,
    output reg                    grp_pre_arm,

    output wire busy
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam integer NW = $clog2(N);
  localparam integer CH_W = QN_F_CONV_CIN_W + 1;
  localparam integer MAP_W = QN_F_CONV_H_W + 1;
  localparam integer K_W = QN_F_CONV_K_W + 1;
  localparam integer TAPS_W = 2 * K_W - 1;
  localparam integer FEATURE_W = QN_F_FC_IN_W + 1;
  localparam integer IN_WORDS_W = MAP_W - 4;
  localparam integer OUT_WORDS_W = MAP_W - 3;
  localparam integer CNT_W = $clog2(N + 1);
  localparam integer SETUP_CYCLES = 6;
  localparam [CNT_W-1:0] N_CNT = N[CNT_W-1:0];
  localparam [6:0] N_CHANNELS = N[6:0];
  localparam [5:0] N_LANES = N[5:0];
  localparam [6:0] PHASE_COUNT = QN_PHASES[6:0];
  localparam [2:0] SETUP_LAST = SETUP_CYCLES[2:0] - 3'd1;
  localparam [4:0] BF16_LANES = 5'd16;
  localparam [4:0] FP32_LANES = 5'd8;
  localparam integer SLICE_W = (N < 16) ? $clog2(16 / N) : 1;
  localparam integer SLICES = 16 / N;
  localparam [SLICE_W-1:0] SLICE_LAST = SLICES[SLICE_W-1:0] - 1'b1;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_SETUP = 3'd1;
  localparam [2:0] S_BLOCK0 = 3'd2;
  localparam [2:0] S_BLOCK1 = 3'd3;
  localparam [2:0] S_BLOCK2 = 3'd4;
  localparam [2:0] S_GROUP = 3'd5;
  localparam [2:0] S_DISCARD = 3'd6;

  reg [2:0] state;
  reg [2:0] setup_count;
  reg discard_second;

  reg [CMD_W-1:0] cmd_q;
  reg [TAG_W-1:0] tag_q;

  // command fields
  wire [QN_F_ARR_EDGE_W-1:0] f_edge = cmd_q[QN_F_ARR_EDGE_LSB+:QN_F_ARR_EDGE_W];
  wire [QN_F_ARR_PAD_W-1:0] f_pad = cmd_q[QN_F_ARR_PAD_LSB+:QN_F_ARR_PAD_W];
  wire f_fp32 = cmd_q[QN_F_ARR_FP32];
  wire [AW-1:0] f_a = cmd_q[QN_F_ARR_A_LSB+:AW];
  wire [AW-1:0] f_b = cmd_q[QN_F_ARR_B_LSB+:AW];
  wire [AW-1:0] f_c = cmd_q[QN_F_ARR_C_LSB+:AW];
  wire [QN_F_CONV_CIN_W-1:0] f_cin = cmd_q[QN_F_CONV_CIN_LSB+:QN_F_CONV_CIN_W];
  wire [QN_F_CONV_COUT_W-1:0] f_cout = cmd_q[QN_F_CONV_COUT_LSB+:QN_F_CONV_COUT_W];
  wire [QN_F_CONV_H_W-1:0] f_h = cmd_q[QN_F_CONV_H_LSB+:QN_F_CONV_H_W];
  wire [QN_F_CONV_W_W-1:0] f_w = cmd_q[QN_F_CONV_W_LSB+:QN_F_CONV_W_W];
  wire [QN_F_CONV_K_W-1:0] f_k = cmd_q[QN_F_CONV_K_LSB+:QN_F_CONV_K_W];
  wire f_bwd = (cmd_q[QN_F_OP_LSB+:QN_F_OP_W] == QN_OP_CONV_BWD);
  wire f_outer = (cmd_q[QN_F_OP_LSB+:QN_F_OP_W] == QN_OP_OUTER);
  wire f_acc = f_outer && cmd_q[QN_F_ARR_ACC];
  wire [QN_F_FC_IMG_W-1:0] f_img = cmd_q[QN_F_FC_IMG_LSB+:QN_F_FC_IMG_W];
  wire [QN_F_FC_IN_W-1:0] f_in = cmd_q[QN_F_FC_IN_LSB+:QN_F_FC_IN_W];
  wire [QN_F_FC_OUT_W-1:0] f_out = cmd_q[QN_F_FC_OUT_LSB+:QN_F_FC_OUT_W];

  // setup stage 1
  reg [2:0] pad_top_s1;
  reg [2:0] pad_left_s1;
  reg [CH_W-1:0] reduce_channels_s1;
  reg [CH_W-1:0] out_channels_s1;
  reg [MAP_W-1:0] height_s1;
  reg [MAP_W-1:0] padded_height_s1;
  reg [MAP_W-1:0] padded_width_s1;
  reg [IN_WORDS_W-1:0] row_words_s1;
  reg [15:0] last_mask_s1;

  // outer product sizes
  reg outer_s1;
  reg [6:0] error_words_s1;
  reg [6:0] act_words_s1;
  reg [AW-1:0] target_tile_step_s2;

  // setup stage 2
  reg [MAP_W-1:0] out_height_s2;
  reg [MAP_W-1:0] out_width_s2;
  reg [8:0] in_plane_s2;
  reg [AW-1:0] input_start_s2;

  // setup stage 3
  reg [OUT_WORDS_W-1:0] out_row_words_s3;
  reg [6:0] column_tiles_s3;
  reg [4:0] row_groups_s3;
  reg [4:0] group_input_step_s3;

  // setup stage 4
  reg [9:0] out_plane_s4;
  reg [5:0] group_output_step_s4;

  // setup stage 5
  reg [AW-1:0] channel_output_step_s5;

  wire [K_W-1:0] k_full = f_outer ? {{(K_W - 1) {1'b0}}, 1'b1} : {1'b0, f_k} + 1'b1;
  wire [2:0] pad_top_full = f_edge[QN_EDGE_TOP] ? f_pad : 3'd0;
  wire [2:0] pad_bottom_full = f_edge[QN_EDGE_BOTTOM] ? f_pad : 3'd0;
  wire [2:0] pad_left_full = f_edge[QN_EDGE_LEFT] ? f_pad : 3'd0;
  wire [2:0] pad_right_full = f_edge[QN_EDGE_RIGHT] ? f_pad : 3'd0;
  wire [TAPS_W-1:0] taps_full = {4'd0, k_full} * {4'd0, k_full};
  wire [8:0] in_plane_full = {2'd0, height_s1} * {6'd0, row_words_s1};
  wire [AW-1:0] kernel_tile_words_full = {{(AW - CH_W) {1'b0}}, cst_cin} *
      {{(AW - TAPS_W) {1'b0}}, cst_taps};
  wire [5:0] pad_top_words = {3'd0, pad_top_s1} * {3'd0, row_words_s1};
  wire [MAP_W-1:0] out_width_m1 = out_width_s2 - 1'b1;
  wire [CH_W-1:0] out_channels_m1 = out_channels_s1 - 1'b1;
  wire [6:0] out_channel_tiles = (out_channels_m1 >> NW) + 7'd1;
  wire [TILE_W-1:0] neuron_tiles = {1'b0, f_out[9:NW]} + 1'b1;
  wire [9:0] out_plane_full = {3'd0, out_height_s2} * {6'd0, out_row_words_s3};
  wire [8:0] blocks_full = {4'd0, row_groups_s3} * {2'd0, column_tiles_s3};
  wire [AW-1:0] channel_output_step_full = {{(AW - 10) {1'b0}}, out_plane_s4} << NW;

  always @(posedge clk) begin
    outer_s1 <= f_outer;
    cst_neurons <= {1'b0, f_out} + 1'b1;
    error_words_s1 <= {1'b0, f_out[9:4]} + 7'd1;
    act_words_s1 <= {1'b0, f_in[9:4]} + 7'd1;
    cst_target_words <= {1'b0, f_in[9:3]} + 8'd1;
    cst_full_tiles <= {1'b0, f_in[9:4]} + {6'd0, f_in[3:0] == 4'd15};
    cst_partial_features <= f_in[3:0] + 4'd1;
    target_tile_step_s2 <= {{(AW - 8) {1'b0}}, cst_target_words} << NW;

    cst_k <= k_full;
    pad_top_s1 <= pad_top_full;
    pad_left_s1 <= pad_left_full;
    cst_cin <= {1'b0, f_cin} + 1'b1;
    cst_cout <= {1'b0, f_cout} + 1'b1;
    reduce_channels_s1 <= f_outer ? {{(CH_W - QN_F_FC_IMG_W) {1'b0}}, f_img} + 1'b1 :
        f_bwd ? {1'b0, f_cout} + 1'b1 :
        {1'b0, f_cin} + 1'b1;
    out_channels_s1 <= f_bwd ? {1'b0, f_cin} + 1'b1 : {1'b0, f_cout} + 1'b1;
    height_s1 <= {1'b0, f_h} + 1'b1;
    padded_height_s1 <= {1'b0, f_h} + 7'd1 + {4'd0, pad_top_full} + {4'd0, pad_bottom_full};
    padded_width_s1 <= {1'b0, f_w} + 7'd1 + {4'd0, pad_left_full} + {4'd0, pad_right_full};
    row_words_s1 <= {1'b0, f_w[5:4]} + 3'd1;
    cst_taps <= taps_full;
    last_mask_s1 <= ~(16'hFFFE << f_w[3:0]);

    out_height_s2 <= padded_height_s1 - {2'd0, cst_k} + 7'd1;
    out_width_s2 <= padded_width_s1 - {2'd0, cst_k} + 7'd1;
    in_plane_s2 <= in_plane_full;
    cst_kernel_tile_words <= kernel_tile_words_full;
    input_start_s2 <= f_a - {{(AW - 6) {1'b0}}, pad_top_words};

    out_row_words_s3 <= f_fp32 ? {1'b0, out_width_m1[5:3]} + 4'd1 :
        {2'b00, out_width_m1[5:4]} + 4'd1;
    column_tiles_s3 <= (out_width_m1 >> NW) + 7'd1;
    row_groups_s3 <= out_height_s2[6:2] + {4'd0, out_height_s2[1:0] != 2'd0};
    cst_channel_tiles <= outer_s1 ? neuron_tiles : {{(TILE_W - 7) {1'b0}}, out_channel_tiles};
    group_input_step_s3 <= {row_words_s1, 2'b00};

    out_plane_s4 <= out_plane_full;
    group_output_step_s4 <= {out_row_words_s3, 2'b00};
    cst_blocks <= blocks_full;

    channel_output_step_s5 <= channel_output_step_full;
  end

  assign cst_kernel = f_b;
  assign cst_row_words = outer_s1 ? 3'd1 : row_words_s1;
  assign cst_last_mask = outer_s1 ? 16'hFFFF : last_mask_s1;
  assign cst_target = f_c;
  assign busy = (state != S_IDLE);

  // block position
  reg [TILE_W-1:0] channel_tile;
  reg [SLICE_W-1:0] slice;
  reg [4:0] row_group;
  reg [6:0] column_tile;
  reg [AW-1:0] kernel_base;
  reg [AW-1:0] channel_output_base;
  reg [AW-1:0] output_base;
  reg [AW-1:0] input_base;
  reg partial_tile;

  // block values, first step
  reg [CH_W-1:0] block_rows_left;
  reg [6:0] block_phases_left;
  reg [6:0] block_cols_left;
  reg [7:0] block_first_column;
  reg [7:0] block_first_row;
  reg [7:0] block_output_word;
  reg [FEATURE_W-1:0] block_neurons_left;
  reg [3:0] block_slice_features;
  reg [6:0] block_tiles_left;
  reg [3:0] block_kernel_lane;
  reg block_last;
  reg [1:0] block_lane_tile;
  reg block_complete;

  // block values, second step
  reg [CNT_W-1:0] block_row_count;
  reg [2:0] block_phases;
  reg [4:0] block_cols;
  reg [3:0] block_word;
  reg [3:0] block_shift;
  reg [1:0] block_extra_words;

  // block values, third step
  reg [N-1:0] block_row_act;
  reg [N-1:0] block_out_mask;
  reg [2:0] block_words_used;
  reg [2:0] block_last_word;
  reg [AW-1:0] block_desc_base;
  reg [1:0] block_desc_words;
  reg [7:0] block_start_row;

  // group position
  reg [CH_W-1:0] reduce_channel;
  reg [3:0] ky;
  reg [AW-1:0] channel_row_addr;
  reg [AW-1:0] row_addr;
  reg [AW-1:0] kernel_addr;
  reg [7:0] input_row;

  wire last_column_tile = (column_tile == column_tiles_s3 - 7'd1);
  wire [6:0] next_column_block = column_tile + 7'd4;
  wire last_tile_block = partial_tile ||
      (next_column_block >= cst_full_tiles && cst_partial_features == 4'd0);
  wire [3:0] slice_first = {{(4 - SLICE_W) {1'b0}}, slice} * N_CHANNELS[3:0];
  wire [3:0] slice_end = slice_first + N_CHANNELS[3:0];
  wire last_slice = (slice == SLICE_LAST) || (partial_tile && slice_end >= cst_partial_features);
  wire [1:0] slice_lane_tile = {1'b0, slice_first[2]};
  wire slice_complete = last_slice || (slice_end[2:0] == 3'd0);
  wire last_row_group = (row_group == row_groups_s3 - 5'd1);
  wire last_channel_tile = (channel_tile == cst_channel_tiles - 1'b1);
  wire last_ky = ({1'b0, ky} == cst_k - 1'b1);
  wire last_reduce_channel = (reduce_channel == reduce_channels_s1 - 1'b1);
  wire emit = (state == S_GROUP) && (!grp_valid || grp_ready);
  wire emit_discard = (state == S_DISCARD) && (!grp_valid || grp_ready);

  // rows of the group inside the map and the band
  wire [3:0] rows_ok;
  wire [15:0] need;

  genvar gp;
  genvar gj;
  generate
    for (gp = 0; gp < QN_PHASES; gp = gp + 1) begin : g_row
      wire [8:0] phase_row = {input_row[7], input_row} + gp;
      assign rows_ok[gp] = (outer_s1 || (!phase_row[8] && (phase_row[7:0] < {1'b0, height_s1}))) &&
          (gp < block_phases);
      assign need[gp*4+:4] = {1'b0, block_words_used & {3{rows_ok[gp]}}};
    end
  endgenerate

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      setup_count <= 3'd0;
      ktrans_start <= 1'b0;
      pre_start <= 1'b0;
      discard_second <= 1'b0;
      grp_valid <= 1'b0;
    end else begin
      ktrans_start <= 1'b0;
      pre_start <= 1'b0;
      if (grp_valid && grp_ready) grp_valid <= 1'b0;
      case (state)
        S_IDLE: begin
          if (start) begin
            state <= S_SETUP;
            setup_count <= 3'd0;
          end
        end
        S_SETUP: begin
          setup_count <= setup_count + 3'd1;
          if (setup_count == SETUP_LAST) begin
            state <= f_acc ? S_DISCARD : S_BLOCK0;
            ktrans_start <= f_bwd;
            pre_start <= f_acc;
            discard_second <= 1'b0;
          end
        end
        // two swap groups that only move the first preloads into the accumulators
        S_DISCARD: begin
          if (emit_discard) begin
            grp_valid <= 1'b1;
            discard_second <= 1'b1;
            if (discard_second) state <= S_BLOCK0;
          end
        end
        S_BLOCK0: state <= S_BLOCK1;
        S_BLOCK1: state <= S_BLOCK2;
        S_BLOCK2: state <= S_GROUP;
        S_GROUP: begin
          if (emit) begin
            grp_valid <= 1'b1;
            if (last_ky && last_reduce_channel) state <= block_last ? S_IDLE : S_BLOCK0;
          end
        end
        default:  state <= S_IDLE;
      endcase
    end
  end

  // command latch
  always @(posedge clk) begin
    if (start && state == S_IDLE) begin
      cmd_q <= start_cmd;
      tag_q <= start_tag;
    end
  end

  // block values
  wire [FEATURE_W-1:0] first_channel = {{(FEATURE_W - TILE_W) {1'b0}}, channel_tile} << NW;
  wire [3:0] next_channel_lane = first_channel[3:0] + N_CHANNELS[3:0];
  wire [6:0] first_column = column_tile << NW;
  // The writeback merges the column tiles of a word and needs them as consecutive blocks, which
  // holds because the column tile is the innermost block loop.
  wire [3:0] col_in_word = f_fp32 ? {1'b0, first_column[2:0]} : first_column[3:0];
  wire [4:0] tile_end = {1'b0, col_in_word} + N_CHANNELS[4:0];
  wire [4:0] word_lanes = f_fp32 ? FP32_LANES : BF16_LANES;
  wire [1:0] lane_tile = (N < 8) ? col_in_word[3:2] : {1'b0, col_in_word[3] && (N == 8)};
  // verilator lint_off UNUSEDSIGNAL
  // the last window lane only matters by the word it falls in
  wire [5:0] shift_span = {2'b00, block_first_column[3:0]} + N_LANES + {1'b0, cst_k} - 6'd2;
  // verilator lint_on UNUSEDSIGNAL
  wire [N-1:0] row_thermometer;
  wire [N-1:0] col_thermometer;
  wire [2:0] word_used;
  wire [2:0] word_last;
  wire [AW-1:0] word_offset = {{(AW - 4) {block_word[3]}}, block_word};

  generate
    for (gp = 0; gp < N; gp = gp + 1) begin : g_therm
      assign row_thermometer[gp] = (gp < block_row_count);
      assign col_thermometer[gp] = (gp < block_cols);
    end
    for (gj = 0; gj < 3; gj = gj + 1) begin : g_wb
      wire [4:0] word_index = {block_word[3], block_word} + gj;
      wire in_span = ({1'b0, block_extra_words} + 3'd1 > gj);
      assign word_used[gj] = !word_index[4] && (word_index < {2'b00, row_words_s1}) && in_span;
      assign word_last[gj] = (word_index == {2'b00, row_words_s1} - 5'd1);
    end
  endgenerate

  // block walk
  always @(posedge clk) begin
    if (state == S_SETUP) begin
      channel_tile <= {TILE_W{1'b0}};
      slice <= {SLICE_W{1'b0}};
      row_group <= 5'd0;
      column_tile <= 7'd0;
      partial_tile <= (cst_full_tiles == 7'd0);
      kernel_base <= f_outer ? f_a : f_b;
      channel_output_base <= f_c;
      output_base <= f_c;
      input_base <= input_start_s2;
    end else if (emit && last_ky && last_reduce_channel && outer_s1 && !last_slice) begin
      slice <= slice + 1'b1;
    end else if (emit && last_ky && last_reduce_channel && outer_s1) begin
      // outer product, column tiles in blocks of four and a block of its own for a partial tile
      slice <= {SLICE_W{1'b0}};
      if (last_tile_block) begin
        column_tile <= 7'd0;
        partial_tile <= (cst_full_tiles == 7'd0);
        channel_tile <= channel_tile + 1'b1;
        channel_output_base <= channel_output_base + target_tile_step_s2;
        output_base <= channel_output_base + target_tile_step_s2;
        if (next_channel_lane == 4'd0) kernel_base <= kernel_base + 1'b1;
      end else if (!partial_tile && next_column_block < cst_full_tiles) begin
        column_tile <= next_column_block;
      end else begin
        column_tile  <= cst_full_tiles;
        partial_tile <= 1'b1;
      end
    end else if (emit && last_ky && last_reduce_channel) begin
      if (last_column_tile) begin
        column_tile <= 7'd0;
        if (last_row_group) begin
          row_group <= 5'd0;
          channel_tile <= channel_tile + 1'b1;
          input_base <= input_start_s2;
          channel_output_base <= channel_output_base + channel_output_step_s5;
          output_base <= channel_output_base + channel_output_step_s5;
          if (next_channel_lane == 4'd0) kernel_base <= kernel_base + cst_kernel_tile_words;
        end else begin
          row_group   <= row_group + 5'd1;
          input_base  <= input_base + {{(AW - 5) {1'b0}}, group_input_step_s3};
          output_base <= output_base + {{(AW - 6) {1'b0}}, group_output_step_s4};
        end
      end else begin
        column_tile <= column_tile + 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (state == S_BLOCK0) begin
      block_rows_left <= out_channels_s1 - first_channel[6:0];
      block_phases_left <= out_height_s2 - {row_group, 2'b00};
      block_cols_left <= out_width_s2 - first_column;
      block_first_column <= outer_s1 ? {4'd0, slice_first} :
          {1'b0, first_column} - {5'd0, pad_left_s1};
      block_first_row <= {1'b0, row_group, 2'b00} - {5'd0, pad_top_s1};
      block_output_word <= outer_s1 ? {column_tile, slice_first[3]} :
          f_fp32 ? {4'd0, first_column[6:3]} : {5'd0, first_column[6:4]};
      block_kernel_lane <= first_channel[3:0];
      block_last <= last_channel_tile &&
          (outer_s1 ? last_tile_block && last_slice : last_row_group && last_column_tile);
      block_lane_tile <= outer_s1 ? slice_lane_tile : lane_tile;
      block_complete <= outer_s1 ? slice_complete : last_column_tile || (tile_end >= word_lanes);
      block_neurons_left <= cst_neurons - first_channel;
      block_slice_features <= cst_partial_features - slice_first;
      block_tiles_left <= cst_full_tiles - column_tile;
    end
    if (state == S_BLOCK1) begin
      if (outer_s1) begin
        block_row_count <= (block_neurons_left >= {4'd0, N_CHANNELS}) ? N_CNT :
            block_neurons_left[CNT_W-1:0];
        block_phases <= partial_tile ? 3'd1 : (block_tiles_left >= PHASE_COUNT) ? PHASE_COUNT[2:0] :
            block_tiles_left[2:0];
        block_cols <= (partial_tile && {1'b0, block_slice_features} < N_CHANNELS[4:0]) ?
            {1'b0, block_slice_features} : N_CHANNELS[4:0];
      end else begin
        block_row_count <= (block_rows_left >= N_CHANNELS) ? N_CNT : block_rows_left[CNT_W-1:0];
        block_phases <= (block_phases_left >= PHASE_COUNT) ? PHASE_COUNT[2:0] :
            block_phases_left[2:0];
        block_cols <= (block_cols_left >= N_CHANNELS) ? N_CHANNELS[4:0] : block_cols_left[4:0];
      end
      block_word <= block_first_column[7:4];
      block_shift <= block_first_column[3:0];
      block_extra_words <= shift_span[5:4];
    end
    if (state == S_BLOCK2) begin
      block_row_act <= row_thermometer;
      block_out_mask <= col_thermometer;
      block_words_used <= outer_s1 ? 3'b001 : word_used;
      block_last_word <= outer_s1 ? 3'b000 : word_last;
      block_desc_base <= output_base + {{(AW - 8) {1'b0}}, block_output_word};
      block_desc_words <= ((f_fp32 || outer_s1) && block_cols > 5'd8) ? 2'd2 : 2'd1;
      block_start_row <= block_first_row;
    end
  end

  // group walk
  always @(posedge clk) begin
    if (state == S_BLOCK2) begin
      reduce_channel <= {CH_W{1'b0}};
      ky <= 4'd0;
      channel_row_addr <= input_base + word_offset;
      row_addr <= outer_s1 ? f_b + {{(AW - 7) {1'b0}}, column_tile} : input_base + word_offset;
      kernel_addr <= kernel_base;
      input_row <= block_first_row;
    end else if (emit && outer_s1) begin
      reduce_channel <= reduce_channel + 1'b1;
      row_addr <= row_addr + {{(AW - 7) {1'b0}}, act_words_s1};
      kernel_addr <= kernel_addr + {{(AW - 7) {1'b0}}, error_words_s1};
    end else if (emit) begin
      kernel_addr <= kernel_addr + {{(AW - K_W) {1'b0}}, cst_k};
      if (last_ky) begin
        ky <= 4'd0;
        reduce_channel <= reduce_channel + 1'b1;
        input_row <= block_start_row;
        channel_row_addr <= channel_row_addr + {{(AW - 9) {1'b0}}, in_plane_s2};
        row_addr <= channel_row_addr + {{(AW - 9) {1'b0}}, in_plane_s2};
      end else begin
        ky <= ky + 4'd1;
        input_row <= input_row + 8'd1;
        row_addr <= row_addr + {{(AW - IN_WORDS_W) {1'b0}}, row_words_s1};
      end
    end
  end

  // group record
  wire [3:0] kmax = cst_k[3:0] - 4'd1;

  always @(posedge clk) begin
    if (emit) begin
      grp_row_addr <= row_addr;
      grp_kern_addr <= kernel_addr;
      grp_need <= need;
      grp_last_word <= block_last_word;
      grp_shift <= block_shift;
      grp_kern_words <= f_bwd ? 5'd0 : cst_k;
      grp_row_act <= block_row_act;
      grp_row_cnt <= block_row_count;
      grp_out_mask <= block_out_mask;
      grp_kmax <= kmax;
      grp_klane <= f_bwd ? 4'd0 : block_kernel_lane;
      grp_blk_last <= last_ky && last_reduce_channel;
      grp_cmd_last <= block_last;
      grp_desc_base <= block_desc_base;
      grp_desc_row_stride <= outer_s1 ? {{(AW - 8) {1'b0}}, cst_target_words} :
          {{(AW - 10) {1'b0}}, out_plane_s4};
      grp_desc_phase_stride <= outer_s1 ? {{(AW - 2) {1'b0}}, 2'd2} :
          {{(AW - OUT_WORDS_W) {1'b0}}, out_row_words_s3};
      grp_desc_fp32 <= f_fp32 || outer_s1;
      grp_desc_words <= block_desc_words;
      grp_desc_rows <= {{(5 - CNT_W) {1'b0}}, block_row_count};
      grp_desc_phases <= block_phases;
      grp_desc_cols <= block_cols;
      grp_desc_lane_tile <= block_lane_tile;
      grp_desc_complete <= block_complete;
      grp_desc_grad <= f_bwd || outer_s1;
      grp_desc_tag <= tag_q;
      grp_desc_discard <= 1'b0;
      grp_no_kern <= 1'b0;
      grp_pre_arm <= 1'b0;
    end else if (emit_discard) begin
      grp_need <= 16'd0;
      grp_kern_words <= 5'd0;
      grp_row_act <= {N{1'b0}};
      grp_row_cnt <= {CNT_W{1'b0}};
      grp_out_mask <= {N{1'b0}};
      grp_kmax <= 4'd0;
      grp_blk_last <= 1'b1;
      grp_cmd_last <= 1'b0;
      grp_desc_fp32 <= 1'b1;
      grp_desc_lane_tile <= 2'd0;
      grp_desc_complete <= 1'b1;
      grp_desc_grad <= 1'b1;
      grp_desc_tag <= tag_q;
      grp_desc_discard <= 1'b1;
      grp_no_kern <= 1'b1;
      grp_pre_arm <= !discard_second;
    end
  end

endmodule
