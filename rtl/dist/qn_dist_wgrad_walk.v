// Block walker of the weight-gradient sequencer.
// We decode CONV_WGRAD in a four-stage setup and walk its blocks (output-channel tile, pass, row
// tile). For each pass a group walk finds the slot mask and the start of the next pass, and each
// block goes out as one record to the fetchers, the preload transposer and the slot issue.
module qn_dist_wgrad_walk #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer CMD_W = 128,
    parameter integer TAG_W = 3,
    parameter integer REC_W = 4 * N + 41 + 3 * AW
) (
    clk,
    rst_n,
    start,
    start_cmd,
    start_tag,
    port_idle,
    cmd_kernel,
    cmd_height,
    cmd_width,
    cmd_accumulate,
    cmd_tag,
    cmd_pad_left,
    cmd_pad_right,
    cmd_out_height,
    cmd_out_width,
    cmd_row_words,
    cmd_error_words,
    cmd_channel_step,
    cmd_error_plane,
    record,
    fetch_ready,
    preload_ready,
    issue_ready,
    fetch_push,
    preload_push,
    issue_push,
    restart,
    busy
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_dist_wgrad_rec.vh"

  localparam integer LOGN = $clog2(N);
  localparam integer SLOTS = 4 * N;
  localparam [WG_DIM_W-1:0] SLOT_COUNT = SLOTS[WG_DIM_W-1:0];
  localparam [WG_TILE_SLOTS_W-1:0] SLOT_COUNT_WIDE = SLOTS[WG_TILE_SLOTS_W-1:0];
  localparam [WG_TILE_SLOTS_W-1:0] N_COUNT_WIDE = N[WG_TILE_SLOTS_W-1:0];
  localparam [WG_DIM_W-1:0] N_ROWS = N[WG_DIM_W-1:0];
  localparam [WG_DIM_W-1:0] TILE_CHANNELS = 16;
  localparam [WG_DIM_W-1:0] TWO_TILES = 32;
  localparam integer TILE_CHANNELS_LOG = 4;
  localparam integer LANES_LOG = 4;

  // zero extensions and steps
  localparam integer PAD_EXT_W = WG_DIM_W - WG_PAD_W;
  localparam integer KERNEL_EXT_W = WG_DIM_W - WG_KERNEL_W;
  localparam integer TAP_EXT_W = WG_DIM_W - WG_TAP_W;
  localparam [WG_DIM_W-1:0] DIM_ONE = 1;
  localparam [WG_KERNEL_W-1:0] KERNEL_ONE = 1;
  localparam [WG_TAP_W-1:0] TAP_ONE = 1;
  localparam signed [WG_IY_W-1:0] IY_ONE = 1;
  localparam [WG_TILE_W-1:0] ZERO_BLOCK_TILE = 2;

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [CMD_W-1:0] start_cmd;
  input wire [TAG_W-1:0] start_tag;
  input wire port_idle;

  // command constants
  output wire [WG_KERNEL_W-1:0] cmd_kernel;
  output wire [WG_DIM_W-1:0] cmd_height;
  output wire [WG_DIM_W-1:0] cmd_width;
  output wire cmd_accumulate;
  output reg [TAG_W-1:0] cmd_tag;
  output reg [WG_PAD_W-1:0] cmd_pad_left;
  output reg [WG_PAD_W-1:0] cmd_pad_right;
  output reg [WG_DIM_W-1:0] cmd_out_height;
  output reg [WG_DIM_W-1:0] cmd_out_width;
  output reg [WG_WORD_W-1:0] cmd_row_words;
  output reg [WG_WORD_W-1:0] cmd_error_words;
  output reg [AW-1:0] cmd_channel_step;
  output reg [AW-1:0] cmd_error_plane;

  // block records
  output wire [REC_W-1:0] record;
  input wire fetch_ready;
  input wire preload_ready;
  input wire issue_ready;
  output wire fetch_push;
  output wire preload_push;
  output wire issue_push;

  output wire restart;
  output wire busy;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 0;
  localparam [STATE_W-1:0] S_SETUP = 1;
  localparam [STATE_W-1:0] S_DISCARD = 2;
  localparam [STATE_W-1:0] S_PASS = 3;
  localparam [STATE_W-1:0] S_EMIT = 4;
  localparam [STATE_W-1:0] S_START = 5;
  localparam [STATE_W-1:0] S_ZERO = 6;

  // command fields
  reg [CMD_W-1:0] command;
  wire [QN_F_ARR_EDGE_W-1:0] field_edge = command[QN_F_ARR_EDGE_LSB+:QN_F_ARR_EDGE_W];
  wire [WG_PAD_W-1:0] field_pad = command[QN_F_ARR_PAD_LSB+:QN_F_ARR_PAD_W];
  wire [AW-1:0] field_input = command[QN_F_ARR_A_LSB+:AW];
  wire [AW-1:0] field_error = command[QN_F_ARR_B_LSB+:AW];
  wire [AW-1:0] field_grad = command[QN_F_ARR_C_LSB+:AW];
  wire field_accumulate = command[QN_F_ARR_ACC];
  wire [WG_DIM_W-1:0] field_cin = {1'b0, command[QN_F_CONV_CIN_LSB+:QN_F_CONV_CIN_W]} + DIM_ONE;
  wire [WG_DIM_W-1:0] field_cout = {1'b0, command[QN_F_CONV_COUT_LSB+:QN_F_CONV_COUT_W]} + DIM_ONE;
  wire [WG_DIM_W-1:0] field_height = {1'b0, command[QN_F_CONV_H_LSB+:QN_F_CONV_H_W]} + DIM_ONE;
  wire [WG_DIM_W-1:0] field_width = {1'b0, command[QN_F_CONV_W_LSB+:QN_F_CONV_W_W]} + DIM_ONE;
  wire [WG_KERNEL_W-1:0] field_kernel =
      {1'b0, command[QN_F_CONV_K_LSB+:QN_F_CONV_K_W]} + KERNEL_ONE;

  // setup, one stage a cycle
  localparam integer SETUP_STAGE_W = 2;
  localparam [SETUP_STAGE_W-1:0] SETUP_PADS = 0;
  localparam [SETUP_STAGE_W-1:0] SETUP_SIZES = 1;
  localparam [SETUP_STAGE_W-1:0] SETUP_ERROR_WORDS = 2;
  localparam [SETUP_STAGE_W-1:0] SETUP_LAST = 3;

  reg [WG_PAD_W-1:0] pad_top;
  reg [WG_SQUARE_W-1:0] kernel_square;
  reg [WG_TILE_SLOTS_W-1:0] tile_slots;
  reg [AW-1:0] input_row_first;
  reg [SETUP_STAGE_W-1:0] setup_stage;

  wire [WG_PAD_W-1:0] pad_bottom = field_edge[QN_EDGE_BOTTOM] ? field_pad : {WG_PAD_W{1'b0}};
  wire [WG_DIM_W-1:0] kernel_dim = {{KERNEL_EXT_W{1'b0}}, field_kernel};
  wire [WG_DIM_W-1:0] out_height_value = field_height + {{PAD_EXT_W{1'b0}}, pad_top} +
      {{PAD_EXT_W{1'b0}}, pad_bottom} - kernel_dim + DIM_ONE;
  wire [WG_DIM_W-1:0] out_width_value = field_width + {{PAD_EXT_W{1'b0}}, cmd_pad_left} +
      {{PAD_EXT_W{1'b0}}, cmd_pad_right} - kernel_dim + DIM_ONE;
  wire [AW-1:0] row_step = {{(AW - WG_WORD_W) {1'b0}}, cmd_row_words};
  wire [AW-1:0] rows_per_channel = {{(AW - WG_DIM_W) {1'b0}}, field_height} -
      {{(AW - WG_KERNEL_W) {1'b0}}, field_kernel} + 1'b1;

  // words of 16 lanes that a row of the given width takes
  function [WG_WORD_W-1:0] row_words;
    input [WG_DIM_W-1:0] width;
    row_words = width[WG_DIM_W-1:LANES_LOG] +
        {{(WG_WORD_W - 1) {1'b0}}, width[LANES_LOG-1:0] != {LANES_LOG{1'b0}}};
  endfunction

  always @(posedge clk) begin
    if (start) begin
      command <= start_cmd;
      cmd_tag <= start_tag;
    end
    case (setup_stage)
      SETUP_PADS: begin
        pad_top <= field_edge[QN_EDGE_TOP] ? field_pad : {WG_PAD_W{1'b0}};
        cmd_pad_left <= field_edge[QN_EDGE_LEFT] ? field_pad : {WG_PAD_W{1'b0}};
        cmd_pad_right <= field_edge[QN_EDGE_RIGHT] ? field_pad : {WG_PAD_W{1'b0}};
        cmd_row_words <= row_words(field_width);
        kernel_square <= {{(WG_SQUARE_W - WG_KERNEL_W) {1'b0}}, field_kernel} *
            {{(WG_SQUARE_W - WG_KERNEL_W) {1'b0}}, field_kernel};
      end
      SETUP_SIZES: begin
        cmd_out_height <= out_height_value;
        cmd_out_width <= out_width_value;
        tile_slots <= {{(WG_TILE_SLOTS_W - WG_DIM_W) {1'b0}}, field_cin} *
            {{(WG_TILE_SLOTS_W - WG_SQUARE_W) {1'b0}}, kernel_square};
        cmd_channel_step <= rows_per_channel * row_step;
        input_row_first <= field_input - {{(AW - WG_PAD_W) {1'b0}}, pad_top} * row_step;
      end
      SETUP_ERROR_WORDS: begin
        cmd_error_words <= row_words(cmd_out_width);
      end
      default: begin
        cmd_error_plane <= {{(AW - WG_DIM_W) {1'b0}}, cmd_out_height} *
            {{(AW - WG_WORD_W) {1'b0}}, cmd_error_words};
      end
    endcase
  end

  // block walk
  reg [STATE_W-1:0] state;
  reg discard_second;
  reg [WG_COUT_TILE_W-1:0] cout_tile;
  reg [WG_COUT_TILE_W-1:0] cout_tile_last;
  reg [WG_DIM_W-1:0] cout_rows_left;
  reg [WG_TILE_SLOTS_W-1:0] slots_left;
  reg [AW-1:0] grad_tile_base;
  reg [AW-1:0] grad_pass_base;
  reg [AW-1:0] error_tile_base;
  reg [AW-1:0] error_row_base;
  reg [WG_TILE_W-1:0] row_tile;
  reg [WG_DIM_W-1:0] rows_left;

  // pass start and the group walk that finds the next one
  reg [WG_TAP_W-1:0] pass_kx_first;
  reg [WG_TAP_W-1:0] pass_ky_first;
  reg [AW-1:0] pass_input_row;
  reg signed [WG_IY_W-1:0] pass_iy_first;
  reg [WG_DIM_W-1:0] group_slot;
  reg [WG_TAP_W-1:0] group_ky;
  reg [AW-1:0] group_input_row;
  reg signed [WG_IY_W-1:0] group_iy;
  reg [SLOTS-1:0] group_mask;
  reg group_tail;
  reg [WG_TAP_W-1:0] group_tail_offset;
  reg [WG_TAP_W-1:0] next_kx_first;

  wire [WG_TAP_W-1:0] kernel_last = field_kernel[WG_TAP_W-1:0] - TAP_ONE;
  wire signed [WG_IY_W-1:0] iy_top = -$signed({{(WG_IY_W - WG_PAD_W) {1'b0}}, pad_top});
  wire [WG_DIM_W-1:0] group_first = group_slot - kernel_dim + DIM_ONE;
  wire last_pass = (slots_left <= SLOT_COUNT_WIDE);
  wire [WG_DIM_W-1:0] pass_length = last_pass ? slots_left[WG_DIM_W-1:0] : SLOT_COUNT;
  wire walk_end = (group_slot >= pass_length);
  wire row_tile_last = (rows_left <= N_ROWS);

  // block records
  wire discard_block = (state == S_DISCARD);
  wire emit = (state == S_EMIT) && fetch_ready && (preload_ready || !field_accumulate) &&
      issue_ready;
  wire emit_discard = discard_block && issue_ready;
  wire final_pass = last_pass && (cout_tile == cout_tile_last);

  // At N = 4 an output-channel tile of at most eight channels never reaches its second FP32
  // word, so we close the pass with a block that has no rows and only writes that word as +0.
  wire need_zero = (N == 4) && !row_tile[1];
  wire zero_block = (state == S_ZERO);
  wire emit_zero = zero_block && issue_ready && (preload_ready || !field_accumulate);
  wire pass_done = (emit && row_tile_last && !need_zero) || emit_zero;

  assign record[WG_FEED_MASK+:SLOTS] = group_mask;
  assign record[WG_TAIL] = group_tail;
  assign record[WG_TAIL_OFFSET+:WG_TAP_W] = group_tail_offset;
  assign record[WG_SLOTS+:WG_DIM_W] = pass_length;
  assign record[WG_SPLIT] = (slots_left <= N_COUNT_WIDE);
  assign record[WG_ROWS+:WG_ROWS_W] = zero_block ? {WG_ROWS_W{1'b0}} :
      row_tile_last ? rows_left[WG_ROWS_W-1:0] : N_ROWS[WG_ROWS_W-1:0];
  assign record[WG_DISCARD] = discard_block;
  assign record[WG_ARM] = discard_block && !discard_second;
  assign record[WG_LAST] = !discard_block && final_pass &&
      (zero_block || (row_tile_last && !need_zero));
  assign record[WG_GRAD_BASE+:AW] = grad_pass_base;
  assign record[WG_ROW_TILE+:WG_TILE_W] = zero_block ? ZERO_BLOCK_TILE : row_tile;
  assign record[WG_COMPLETE] = discard_block || zero_block || row_tile_last ||
      ((N == 4) && row_tile[0]);
  assign record[WG_KX_FIRST+:WG_TAP_W] = pass_kx_first;
  assign record[WG_INPUT_ROW+:AW] = pass_input_row;
  assign record[WG_IY_FIRST+:WG_IY_W] = pass_iy_first;
  assign record[WG_ERROR_BASE+:AW] = error_row_base;
  assign record[WG_KY_FIRST+:WG_TAP_W] = pass_ky_first;
  assign record[WG_STREAM_LAST] = (state == S_EMIT) && final_pass && row_tile_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      setup_stage <= SETUP_PADS;
      discard_second <= 1'b0;
    end else begin
      case (state)
        S_IDLE: begin
          setup_stage <= SETUP_PADS;
          if (start) state <= S_SETUP;
        end
        S_SETUP: begin
          if (setup_stage != SETUP_LAST) setup_stage <= setup_stage + 1'b1;
          else if (port_idle) begin
            state <= field_accumulate ? S_DISCARD : S_START;
            discard_second <= 1'b0;
          end
        end
        S_DISCARD: begin
          if (emit_discard) begin
            discard_second <= 1'b1;
            if (discard_second) state <= S_START;
          end
        end
        S_START: begin
          state <= S_PASS;
        end
        S_PASS: begin
          if (walk_end) state <= S_EMIT;
        end
        S_ZERO: begin
          if (emit_zero) state <= final_pass ? S_IDLE : S_START;
        end
        default: begin
          if (emit && row_tile_last) state <= need_zero ? S_ZERO : final_pass ? S_IDLE : S_START;
        end
      endcase
    end
  end

  wire cout_whole_tiles = (field_cout[TILE_CHANNELS_LOG-1:0] == {TILE_CHANNELS_LOG{1'b0}});

  always @(posedge clk) begin
    if (state == S_SETUP) begin
      cout_tile <= {WG_COUT_TILE_W{1'b0}};
      cout_tile_last <= field_cout[WG_DIM_W-1:TILE_CHANNELS_LOG] -
          {{(WG_COUT_TILE_W - 1) {1'b0}}, cout_whole_tiles};
      cout_rows_left <= field_cout;
      rows_left <= (field_cout > TILE_CHANNELS) ? TILE_CHANNELS : field_cout;
      row_tile <= {WG_TILE_W{1'b0}};
      slots_left <= tile_slots;
      grad_tile_base <= field_grad;
      grad_pass_base <= field_grad;
      error_tile_base <= field_error;
      error_row_base <= field_error;
      pass_kx_first <= {WG_TAP_W{1'b0}};
      pass_ky_first <= {WG_TAP_W{1'b0}};
      pass_input_row <= input_row_first;
      pass_iy_first <= iy_top;
    end

    // group walk from the pass start
    if (state == S_SETUP || pass_done) begin
      group_mask <= {SLOTS{1'b0}};
      group_tail <= 1'b0;
    end
    if (state == S_PASS) begin
      if (!walk_end) begin
        group_mask[group_slot[LOGN+1:0]] <= 1'b1;
        group_slot <= group_slot + kernel_dim;
        if (group_ky == kernel_last) begin
          group_ky <= {WG_TAP_W{1'b0}};
          group_input_row <= group_input_row + cmd_channel_step;
          group_iy <= iy_top;
        end else begin
          group_ky <= group_ky + TAP_ONE;
          group_input_row <= group_input_row + row_step;
          group_iy <= group_iy + IY_ONE;
        end
      end else begin
        if (group_slot < SLOT_COUNT) group_mask[group_slot[LOGN+1:0]] <= 1'b1;
        group_tail <= (group_slot >= SLOT_COUNT) && (group_first < SLOT_COUNT);
        group_tail_offset <= group_slot[WG_TAP_W-1:0] - SLOT_COUNT[WG_TAP_W-1:0];
        next_kx_first <= pass_length[WG_TAP_W-1:0] - group_first[WG_TAP_W-1:0];
      end
    end else if (state == S_START) begin
      group_slot <= {{TAP_EXT_W{1'b0}}, kernel_last} - {{TAP_EXT_W{1'b0}}, pass_kx_first};
      group_ky <= pass_ky_first;
      group_input_row <= pass_input_row;
      group_iy <= pass_iy_first;
    end

    // row tiles, passes and output-channel tiles
    if (emit && !row_tile_last) begin
      row_tile <= row_tile + 1'b1;
      rows_left <= rows_left - N_ROWS;
      error_row_base <= error_row_base + (cmd_error_plane << LOGN);
    end
    if (pass_done) begin
      row_tile <= {WG_TILE_W{1'b0}};
      if (!last_pass) begin
        rows_left <= (cout_rows_left > TILE_CHANNELS) ? TILE_CHANNELS : cout_rows_left;
        error_row_base <= error_tile_base;
        slots_left <= slots_left - {{(WG_TILE_SLOTS_W - WG_DIM_W) {1'b0}}, pass_length};
        grad_pass_base <= grad_pass_base + {{(AW - WG_DIM_W - 1) {1'b0}}, pass_length, 1'b0};
        pass_kx_first <= next_kx_first;
        pass_ky_first <= group_ky;
        pass_input_row <= group_input_row;
        pass_iy_first <= group_iy;
      end else begin
        cout_tile <= cout_tile + 1'b1;
        cout_rows_left <= cout_rows_left - TILE_CHANNELS;
        rows_left <= (cout_rows_left > TWO_TILES) ? TILE_CHANNELS : cout_rows_left - TILE_CHANNELS;
        error_tile_base <= error_tile_base + (cmd_error_plane << TILE_CHANNELS_LOG);
        error_row_base <= error_tile_base + (cmd_error_plane << TILE_CHANNELS_LOG);
        slots_left <= tile_slots;
        grad_tile_base <= grad_tile_base + {tile_slots[AW-2:0], 1'b0};
        grad_pass_base <= grad_tile_base + {tile_slots[AW-2:0], 1'b0};
        pass_kx_first <= {WG_TAP_W{1'b0}};
        pass_ky_first <= {WG_TAP_W{1'b0}};
        pass_input_row <= input_row_first;
        pass_iy_first <= iy_top;
      end
    end
  end

  assign cmd_kernel = field_kernel;
  assign cmd_height = field_height;
  assign cmd_width = field_width;
  assign cmd_accumulate = field_accumulate;

  assign fetch_push = emit;
  assign preload_push = (emit || emit_zero) && field_accumulate;
  assign issue_push = emit || emit_discard || emit_zero;
  assign restart = (state == S_SETUP) && (setup_stage == SETUP_LAST) && port_idle;
  assign busy = (state != S_IDLE);

endmodule
